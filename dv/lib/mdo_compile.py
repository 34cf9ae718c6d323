"""Schedule compiler for test graphs and collectives."""

import random

from mdo_defs import D
from mdo_image import Buffer, ScheduleImage, Vertex, align

# Element sizes in bytes per format
ELEMENT_BYTES = {
    D.FMT_FP32: 4,
    D.FMT_BF16: 2,
    D.FMT_FP16: 2,
    D.FMT_E4M3: 1,
    D.FMT_E5M2: 1,
    D.FMT_INT32: 4,
    D.FMT_FP64: 8,
    D.FMT_INT64: 8,
}


def _finish(image):
    """Give every vertex without a predecessor a root edge."""
    reached = set(image.root)
    for vertex in image.vertices:
        reached.update(vertex.succ)
    for index in range(len(image.vertices)):
        if index not in reached:
            image.root.append(index)
    return image


# Plain graphs


def nop_chain(count):
    image = ScheduleImage(vertices=[Vertex() for _ in range(count)], root=[0])
    for index in range(count - 1):
        image.vertices[index].succ = [index + 1]
    return image


def nop_tree(count, fanout=2):
    image = ScheduleImage(vertices=[Vertex() for _ in range(count)], root=[0])
    for index in range(1, count):
        image.vertices[(index - 1) // fanout].succ.append(index)
    return image


def nop_fan(count):
    """Root span holds every vertex."""
    return ScheduleImage(vertices=[Vertex() for _ in range(count)], root=list(range(count)))


def random_dag(count, edge_count, rng=None, root_width=None):
    """NOP DAG with exactly edge_count edges including the root span.

    Edges only go from a lower to a higher index, so the graph has no cycle,
    and every vertex gets at least one edge so every vertex is reached.
    Duplicate edges are allowed, as the image format permits.
    """
    rng = rng or random.Random(1)
    assert edge_count >= count
    image = ScheduleImage(vertices=[Vertex() for _ in range(count)])
    width = root_width or max(1, min(count, edge_count // 64))
    image.root = sorted(rng.sample(range(count), 1)) if width == 1 else sorted(rng.sample(range(count), width))
    if 0 not in image.root:
        image.root[0] = 0
    roots = set(image.root)

    # Give each non-root vertex one predecessor
    for index in range(1, count):
        if index in roots:
            continue
        image.vertices[rng.randrange(index)].succ.append(index)
    spare = edge_count - len(image.root) - sum(len(v.succ) for v in image.vertices)
    assert spare >= 0, "edge budget too small for the vertex count"

    # Spend the rest on random forward edges
    while spare > 0:
        target = rng.randrange(1, count) if count > 1 else None
        if target is None:
            image.root.append(0)
        else:
            image.vertices[rng.randrange(target)].succ.append(target)
        spare -= 1
    for vertex in image.vertices:
        vertex.succ.sort()
    return image


def copy_chain(pairs, scratch_bytes=0):
    """COPY vertices run in sequence.

    pairs is a list of (source buffer, source offset, destination buffer,
    destination offset, length); buffers are Buffer objects shared by index.
    """
    buffers = []
    index_of = {}

    def buffer_index(buffer):
        key = id(buffer)
        if key not in index_of:
            index_of[key] = len(buffers)
            buffers.append(buffer)
        return index_of[key]

    image = ScheduleImage(scratch_bytes=scratch_bytes, root=[0])
    image.buffers = buffers
    for source, source_offset, dest, dest_offset, length in pairs:
        image.add(
            Vertex(
                opcode=D.OPC_COPY,
                buf_a=buffer_index(source),
                off_a=source_offset,
                buf_b=buffer_index(dest),
                off_b=dest_offset,
                length=length,
            )
        )
    for index in range(len(image.vertices) - 1):
        image.vertices[index].succ = [index + 1]
    return image


# Collectives
#
# Each builder returns the image of one rank. A step's vertices depend on
# every vertex of the step before, so buffers are never read and written by
# two steps at once. Tags carry the step so that messages of two steps never
# match each other.


def _chunks(total, parts, unit):
    chunk = align(-(-total // parts), max(128, unit))
    return [(i * chunk, max(0, min(chunk, total - i * chunk))) for i in range(parts)]


def _link_steps(image, steps):
    previous = None
    for step in steps:
        if previous is None:
            image.root.extend(step)
        else:
            for before in previous:
                image.vertices[before].succ.extend(step)
        previous = step


def ring_allreduce(ranks, rank, total_bytes, fmt=D.FMT_FP32, op=D.ROP_SUM, comm=0, base_addr=0x4000_0000):
    """Reduce-scatter then allgather around the ring, in place in buffer 0."""
    element = ELEMENT_BYTES[fmt]
    buffers = [Buffer(base_addr, align(total_bytes))]
    image = ScheduleImage(buffers=buffers)
    right = (rank + 1) % ranks
    left = (rank - 1) % ranks
    chunks = _chunks(total_bytes, ranks, element)
    steps = []

    # Reduce-scatter
    for step in range(ranks - 1):
        send_offset, send_len = chunks[(rank - step) % ranks]
        recv_offset, recv_len = chunks[(rank - step - 1) % ranks]
        vertices = []
        if send_len:
            vertices.append(image.add(Vertex(opcode=D.OPC_SEND, buf_a=0, off_a=send_offset, length=send_len, comm=comm, rank=right, tag=step)))
        if recv_len:
            vertices.append(
                image.add(
                    Vertex(
                        opcode=D.OPC_RECV_REDUCE,
                        fmt=fmt,
                        op=op,
                        buf_a=0,
                        off_a=recv_offset,
                        buf_b=0,
                        off_b=recv_offset,
                        length=recv_len,
                        comm=comm,
                        rank=left,
                        tag=step,
                    )
                )
            )
        steps.append(vertices)

    # Allgather
    for step in range(ranks - 1):
        send_offset, send_len = chunks[(rank + 1 - step) % ranks]
        recv_offset, recv_len = chunks[(rank - step) % ranks]
        tag = ranks + step
        vertices = []
        if send_len:
            vertices.append(image.add(Vertex(opcode=D.OPC_SEND, buf_a=0, off_a=send_offset, length=send_len, comm=comm, rank=right, tag=tag)))
        if recv_len:
            vertices.append(image.add(Vertex(opcode=D.OPC_RECV, buf_b=0, off_b=recv_offset, length=recv_len, comm=comm, rank=left, tag=tag)))
        steps.append(vertices)
    _link_steps(image, [s for s in steps if s])
    return _finish(image)


def ring_allgather(ranks, rank, block_bytes, comm=0, base_addr=0x4000_0000):
    """Ring allgather in place: rank r's block sits at r times the aligned block size in buffer 0."""
    block = align(block_bytes)
    image = ScheduleImage(buffers=[Buffer(base_addr, block * ranks)])
    right = (rank + 1) % ranks
    left = (rank - 1) % ranks
    steps = []
    for step in range(ranks - 1):
        send_block = (rank - step) % ranks
        recv_block = (rank - step - 1) % ranks
        send = image.add(Vertex(opcode=D.OPC_SEND, buf_a=0, off_a=send_block * block, length=block_bytes, comm=comm, rank=right, tag=step))
        receive = image.add(Vertex(opcode=D.OPC_RECV, buf_b=0, off_b=recv_block * block, length=block_bytes, comm=comm, rank=left, tag=step))
        steps.append([send, receive])
    _link_steps(image, steps)
    return _finish(image)


def recursive_doubling_allreduce(ranks, rank, total_bytes, fmt=D.FMT_FP32, op=D.ROP_SUM, comm=0, base_addr=0x4000_0000):
    """Exchange with rank ^ 2^k, reducing into two buffers in turn.

    The rank count must be a power of two. The result lands in buffer
    (log2(ranks) % 2).
    """
    assert ranks & (ranks - 1) == 0 and ranks > 1
    size = align(total_bytes)
    buffers = [Buffer(base_addr, size), Buffer(base_addr + size, size)]
    image = ScheduleImage(buffers=buffers)
    steps = []
    for step in range(ranks.bit_length() - 1):
        partner = rank ^ (1 << step)
        source = step % 2
        send = image.add(Vertex(opcode=D.OPC_SEND, buf_a=source, length=total_bytes, comm=comm, rank=partner, tag=step))
        reduce = image.add(
            Vertex(
                opcode=D.OPC_RECV_REDUCE,
                fmt=fmt,
                op=op,
                buf_a=source,
                buf_b=1 - source,
                length=total_bytes,
                comm=comm,
                rank=partner,
                tag=step,
            )
        )
        steps.append([send, reduce])
    _link_steps(image, steps)
    return _finish(image)


def binomial_broadcast(ranks, rank, total_bytes, root=0, comm=0, base_addr=0x4000_0000):
    """Binomial tree broadcast of buffer 0 from root."""
    buffers = [Buffer(base_addr, align(total_bytes))]
    image = ScheduleImage(buffers=buffers)
    relative = (rank - root) % ranks
    receive = None
    mask = 1
    while mask < ranks:
        if relative & mask:
            parent = (relative - mask + root) % ranks
            receive = image.add(Vertex(opcode=D.OPC_RECV, buf_b=0, length=total_bytes, comm=comm, rank=parent, tag=0))
            break
        mask <<= 1
    mask >>= 1
    sends = []
    while mask > 0:
        if relative + mask < ranks:
            child = (relative + mask + root) % ranks
            sends.append(image.add(Vertex(opcode=D.OPC_SEND, buf_a=0, length=total_bytes, comm=comm, rank=child, tag=0)))
        mask >>= 1
    if receive is None:
        image.root.extend(sends)
        if not sends:
            image.root.append(image.add(Vertex()))
    else:
        image.root.append(receive)
        image.vertices[receive].succ.extend(sends)
    return image


def sparse_neighbor_exchange(ranks, rank, neighbors, block_bytes, comm=0, base_addr=0x4000_0000):
    """Send buffer 0 to every neighbor and receive each neighbor's block.

    neighbors maps a rank to the ranks it exchanges with, and must be
    symmetric. Receives land in buffer 1 at the neighbor's position in the
    list, and a final NOP joins all transfers.
    """
    peers = sorted(neighbors[rank])
    for peer in peers:
        assert rank in neighbors[peer], "neighbor lists must be symmetric"
    block = align(block_bytes)
    buffers = [Buffer(base_addr, block), Buffer(base_addr + block, block * max(1, len(peers)))]
    image = ScheduleImage(buffers=buffers)
    transfers = []
    for position, peer in enumerate(peers):
        transfers.append(image.add(Vertex(opcode=D.OPC_SEND, buf_a=0, length=block_bytes, comm=comm, rank=peer, tag=rank)))
        transfers.append(
            image.add(Vertex(opcode=D.OPC_RECV, buf_b=1, off_b=position * block, length=block_bytes, comm=comm, rank=peer, tag=peer))
        )
    join = image.add(Vertex())
    for vertex in transfers:
        image.vertices[vertex].succ.append(join)
    image.root.extend(transfers or [join])
    return image


def point_to_point(sends, receives, block_bytes, comm=0, base_addr=0x4000_0000, after=()):
    """Sends and receives of one rank, each on a block of its own, joined by a final NOP.

    Send i is a dict of rank, tag and length and reads block i of buffer 0.
    Receive j is a dict of rank, tag, length and optionally any_source and
    any_tag, and lands in block j of buffer 1. Each pair (j, k) of after makes
    receive k wait for receive j. Vertex i is send i and vertex
    len(sends) + j is receive j.
    """
    block = align(block_bytes)
    buffers = [Buffer(base_addr, block * max(1, len(sends))), Buffer(base_addr + block * max(1, len(sends)), block * max(1, len(receives)))]
    image = ScheduleImage(buffers=buffers)
    for position, send in enumerate(sends):
        image.add(Vertex(opcode=D.OPC_SEND, buf_a=0, off_a=position * block, length=send["length"], comm=comm, rank=send["rank"], tag=send["tag"]))
    first = len(sends)
    for position, receive in enumerate(receives):
        any_source = bool(receive.get("any_source"))
        any_tag = bool(receive.get("any_tag"))
        image.add(
            Vertex(
                opcode=D.OPC_RECV,
                buf_b=1,
                off_b=position * block,
                length=receive["length"],
                comm=comm,
                rank=0 if any_source else receive["rank"],
                tag=0 if any_tag else receive["tag"],
                any_source=any_source,
                any_tag=any_tag,
            )
        )
    waiting = set()
    for earlier, later in after:
        image.vertices[first + earlier].succ.append(first + later)
        waiting.add(first + later)
    join = image.add(Vertex())
    for vertex in range(join):
        image.vertices[vertex].succ.append(join)
    image.root.extend(vertex for vertex in range(join) if vertex not in waiting)
    return image
