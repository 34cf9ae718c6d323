"""Schedule image validation and decoding."""

from dataclasses import dataclass, field

from mdo_defs import D

HEADER_BYTES = 128
BUFFER_ENTRY_BYTES = D.BUFE_BITS // 8
VERTEX_BYTES = D.VREC_BITS // 8
EDGE_BYTES = D.EDGE_ENTRY_BITS // 8

RECEIVES = (D.OPC_RECV, D.OPC_RECV_REDUCE)
REMOTE_OPS = (D.OPC_SEND, D.OPC_RECV, D.OPC_RECV_REDUCE, D.OPC_PUT, D.OPC_GET)

# Formats and operators legal in RECV_REDUCE, per variant
FORMATS = {
    D.VARIANT_A: {D.FMT_FP32, D.FMT_BF16, D.FMT_FP16, D.FMT_E4M3, D.FMT_E5M2, D.FMT_INT32},
    D.VARIANT_H: {D.FMT_FP64, D.FMT_FP32, D.FMT_INT64, D.FMT_INT32},
}
OPERATORS = {
    D.VARIANT_A: {D.ROP_SUM, D.ROP_MIN, D.ROP_MAX},
    D.VARIANT_H: {D.ROP_SUM, D.ROP_PROD, D.ROP_MIN, D.ROP_MAX, D.ROP_AND, D.ROP_OR, D.ROP_XOR},
}
INTEGER_FORMATS = {D.FMT_INT32, D.FMT_INT64}
BITWISE_OPERATORS = {D.ROP_AND, D.ROP_OR, D.ROP_XOR}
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

# Buffer roles: opcode -> ((buffer field, remote required), ...)
BUFFER_USE = {
    D.OPC_NOP: (),
    D.OPC_SEND: (("a", False),),
    D.OPC_RECV: (("b", False),),
    D.OPC_RECV_REDUCE: (("a", False), ("b", False)),
    D.OPC_PUT: (("a", False), ("b", True)),
    D.OPC_GET: (("a", False), ("b", True)),
    D.OPC_COPY: (("a", False), ("b", False)),
}


class LoadError(Exception):
    """A failed check, with the image byte offset where the stream meets it."""

    def __init__(self, code, detail=0, position=0):
        super().__init__(f"load error {code:#x} detail {detail}")
        self.code = code
        self.detail = detail
        self.position = position


def bits(word, lsb, width):
    return (word >> lsb) & ((1 << width) - 1)


@dataclass
class BufferEntry:
    addr: int
    size: int
    scratch: bool
    remote: bool


@dataclass
class Operation:
    """One vertex after validation, with absolute addresses."""

    index: int
    opcode: int
    fmt: int
    op: int
    saturate: bool
    any_source: bool
    any_tag: bool
    comm: int
    rank: int
    peer: int
    tag: int
    length: int
    addr_a: int
    addr_b: int
    succ_start: int
    succ_count: int


@dataclass
class Schedule:
    vertex_count: int
    edge_count: int
    root_count: int
    scratch_bytes: int
    operations: list
    edges: list
    indegree: list
    vertex_blocks: int
    edge_blocks: int
    image_addr: int = 0
    image_bytes: int = 0

    def successors(self, vertex):
        operation = self.operations[vertex]
        return self.edges[operation.succ_start : operation.succ_start + operation.succ_count]

    def root(self):
        return self.edges[: self.root_count]


@dataclass
class LoadContext:
    """What the loader sees besides the image."""

    variant: int
    handle: int
    image_addr: int
    load_bytes: int
    free_vertex_blocks: int
    free_edge_blocks: int
    scratch_base: int
    scratch_slice: int
    comms: dict = field(default_factory=dict)
    rankmap: dict = field(default_factory=dict)


def blocks(count, size):
    return -(-count // size)


class ImageLoader:
    """Validates an image in stream order; the first failing check wins.

    Header checks come first (detail 0), then the buffer table (detail is
    the buffer index), the vertices (vertex index), the edges (edge index)
    and finally the reached count (detail 0).
    """

    def __init__(self, read):
        self.read = read

    def load(self, ctx, fault=None):
        """Return the Schedule or raise LoadError.

        fault is the image byte offset of the first 2 KB read that returns
        an error response, or None. It wins over a check failing at or after
        the start of that read.
        """
        try:
            schedule = self._load(ctx)
        except LoadError as error:
            if fault is not None and fault // 2048 * 2048 <= error.position:
                raise LoadError(D.ERR_FETCH, 0, fault) from None
            raise
        if fault is not None:
            raise LoadError(D.ERR_FETCH, 0, fault)
        return schedule

    def _load(self, ctx):
        # Check the LOAD command itself before any read
        if ctx.image_addr % 128 or ctx.load_bytes < HEADER_BYTES:
            raise LoadError(D.ERR_BAD_LAYOUT, 0, -1)
        header = int.from_bytes(self.read(ctx.image_addr, HEADER_BYTES), "little")
        h = {name: bits(header, lsb, 32) for name, lsb in _HEADER.items()}
        self._check_header(h, ctx)
        buffers = self._check_buffers(h, ctx)
        operations = self._check_vertices(h, ctx, buffers)
        edges, indegree = self._check_edges(h, ctx, operations)

        # Check reached count
        reached = sum(1 for count in indegree if count > 0)
        if reached != h["vertex_count"]:
            raise LoadError(D.ERR_UNREACHED, 0, h["image_bytes"])
        return Schedule(
            vertex_count=h["vertex_count"],
            edge_count=h["edge_count"],
            root_count=h["root_count"],
            scratch_bytes=h["scratch_bytes"],
            operations=operations,
            edges=edges,
            indegree=indegree,
            vertex_blocks=blocks(h["vertex_count"], D.VBLOCK_SIZE),
            edge_blocks=blocks(h["edge_count"], D.EBLOCK_SIZE),
            image_addr=ctx.image_addr,
            image_bytes=ctx.load_bytes,
        )

    # Header

    def _check_header(self, h, ctx):
        if h["magic"] != D.IMG_MAGIC:
            raise LoadError(D.ERR_BAD_MAGIC)
        if h["version"] != D.IMG_VERSION:
            raise LoadError(D.ERR_BAD_VERSION)
        vertex_count = h["vertex_count"]
        edge_count = h["edge_count"]
        layout_ok = (
            h["image_bytes"] == ctx.load_bytes
            and h["vertex_offset"] % 128 == 0
            and h["edge_offset"] % 128 == 0
            and h["vertex_offset"] >= HEADER_BYTES + BUFFER_ENTRY_BYTES * h["buffer_count"]
            and h["edge_offset"] >= h["vertex_offset"] + VERTEX_BYTES * vertex_count
            and h["edge_offset"] + EDGE_BYTES * edge_count <= h["image_bytes"]
        )
        if not layout_ok:
            raise LoadError(D.ERR_BAD_LAYOUT)
        if vertex_count == 0 or vertex_count > D.VERTEX_LIMIT:
            raise LoadError(D.ERR_VERTEX_LIMIT)
        if edge_count > D.EDGE_LIMIT:
            raise LoadError(D.ERR_EDGE_LIMIT)
        if h["buffer_count"] > D.BUFFER_LIMIT:
            raise LoadError(D.ERR_BAD_BUFFER)
        if h["root_start"] != 0 or h["root_count"] > edge_count:
            raise LoadError(D.ERR_BAD_SPAN)
        if blocks(vertex_count, D.VBLOCK_SIZE) > ctx.free_vertex_blocks:
            raise LoadError(D.ERR_NO_VERTEX_SPACE)
        if blocks(edge_count, D.EBLOCK_SIZE) > ctx.free_edge_blocks:
            raise LoadError(D.ERR_NO_EDGE_SPACE)
        if h["scratch_bytes"] % 128 or h["scratch_bytes"] > ctx.scratch_slice:
            raise LoadError(D.ERR_NO_SCRATCH)

    # Buffer table

    def _check_buffers(self, h, ctx):
        buffers = []
        for index in range(h["buffer_count"]):
            raw = self.read(ctx.image_addr + HEADER_BYTES + BUFFER_ENTRY_BYTES * index, BUFFER_ENTRY_BYTES)
            word = int.from_bytes(raw, "little")
            addr = bits(word, D.BUFE_ADDR_LSB, 64)
            size = bits(word, D.BUFE_SIZE_LSB, 32)
            flags = bits(word, D.BUFE_FLAGS_LSB, 32)
            scratch = bool(flags >> D.BUFE_FLAG_SCRATCH & 1)
            remote = bool(flags >> D.BUFE_FLAG_REMOTE & 1)
            position = HEADER_BYTES + BUFFER_ENTRY_BYTES * index
            if addr % 128:
                raise LoadError(D.ERR_BAD_ALIGN, index, position)
            if scratch and remote:
                raise LoadError(D.ERR_BAD_BUFFER, index, position)
            if scratch and addr + size > h["scratch_bytes"]:
                raise LoadError(D.ERR_NO_SCRATCH, index, position)
            if scratch:
                addr += ctx.scratch_base + ctx.handle * ctx.scratch_slice
            buffers.append(BufferEntry(addr, size, scratch, remote))
        return buffers

    # Vertex array

    def _check_vertices(self, h, ctx, buffers):
        operations = []
        running = h["root_count"]
        for index in range(h["vertex_count"]):
            raw = self.read(ctx.image_addr + h["vertex_offset"] + VERTEX_BYTES * index, VERTEX_BYTES)
            word = int.from_bytes(raw, "little")
            position = h["vertex_offset"] + VERTEX_BYTES * index
            try:
                operation = self._check_vertex(index, word, ctx, buffers)
                if operation.succ_start != running:
                    raise LoadError(D.ERR_BAD_SPAN, index)
                running += operation.succ_count
                if running > h["edge_count"]:
                    raise LoadError(D.ERR_BAD_SPAN, index)
            except LoadError as error:
                error.position = position
                raise
            operations.append(operation)

        # Check that the spans cover the whole edge array
        if running != h["edge_count"]:
            last = h["vertex_count"] - 1
            raise LoadError(D.ERR_BAD_SPAN, last, h["vertex_offset"] + VERTEX_BYTES * last)
        return operations

    def _check_vertex(self, index, word, ctx, buffers):
        opcode = bits(word, D.VREC_OPCODE_LSB, D.OPC_W)
        fmt = bits(word, D.VREC_FORMAT_LSB, D.FMT_W)
        op = bits(word, D.VREC_OPERATOR_LSB, D.ROP_W)
        saturate = bool(bits(word, D.VREC_SATURATE_BIT, 1))
        any_source = bool(bits(word, D.VREC_ANY_SOURCE_BIT, 1))
        any_tag = bool(bits(word, D.VREC_ANY_TAG_BIT, 1))
        buf_a = bits(word, D.VREC_BUFFER_A_LSB, D.BUFFER_W)
        buf_b = bits(word, D.VREC_BUFFER_B_LSB, D.BUFFER_W)
        comm = bits(word, D.VREC_COMM_LSB, D.COMM_W)
        rank = bits(word, D.VREC_RANK_LSB, D.RANK_W)
        tag = bits(word, D.VREC_TAG_LSB, 32)
        length = bits(word, D.VREC_LENGTH_LSB, 32)
        off_a = bits(word, D.VREC_OFFSET_A_LSB, 32)
        off_b = bits(word, D.VREC_OFFSET_B_LSB, 32)
        succ_start = bits(word, D.VREC_SUCC_START_LSB, 32)
        succ_count = bits(word, D.VREC_SUCC_COUNT_LSB, 32)

        # Check opcode and wildcard flags
        if opcode > D.OPC_LAST:
            raise LoadError(D.ERR_BAD_OPCODE, index)
        if (any_source or any_tag) and opcode not in RECEIVES:
            raise LoadError(D.ERR_BAD_OPCODE, index)

        # Check communicator and rank
        peer = 0
        if opcode in REMOTE_OPS:
            entry = ctx.comms.get(comm)
            if entry is None or not entry["valid"]:
                raise LoadError(D.ERR_BAD_COMM, index)
            if not (any_source and opcode in RECEIVES):
                if rank >= entry["size"] or rank == entry["rank"] or entry["base"] + rank >= D.RANKMAP_COUNT:
                    raise LoadError(D.ERR_BAD_RANK, index)
                peer = ctx.rankmap.get(entry["base"] + rank, 0)

        # Check reduction format and operator
        if opcode == D.OPC_RECV_REDUCE:
            if fmt not in FORMATS[ctx.variant]:
                raise LoadError(D.ERR_BAD_FORMAT, index)
            if op not in OPERATORS[ctx.variant] or (op in BITWISE_OPERATORS and fmt not in INTEGER_FORMATS):
                raise LoadError(D.ERR_BAD_OPERATOR, index)
            if length % ELEMENT_BYTES[fmt]:
                raise LoadError(D.ERR_BAD_LENGTH, index)

        # Check buffers in role order A then B
        addresses = {"a": 0, "b": 0}
        for role, remote in BUFFER_USE[opcode]:
            buffer_index = buf_a if role == "a" else buf_b
            offset = off_a if role == "a" else off_b
            if buffer_index >= len(buffers) or buffers[buffer_index].remote != remote:
                raise LoadError(D.ERR_BAD_BUFFER, index)
            if offset % 128:
                raise LoadError(D.ERR_BAD_ALIGN, index)
            if length == 0 or offset + length > buffers[buffer_index].size:
                raise LoadError(D.ERR_BAD_LENGTH, index)
            addresses[role] = buffers[buffer_index].addr + offset
        return Operation(
            index=index,
            opcode=opcode,
            fmt=fmt,
            op=op,
            saturate=saturate,
            any_source=any_source,
            any_tag=any_tag,
            comm=comm,
            rank=rank,
            peer=peer,
            tag=tag,
            length=length,
            addr_a=addresses["a"],
            addr_b=addresses["b"],
            succ_start=succ_start,
            succ_count=succ_count,
        )

    # Edge array

    def _check_edges(self, h, ctx, operations):
        edge_count = h["edge_count"]
        edge_addr = ctx.image_addr + h["edge_offset"]
        raw = self.read(edge_addr, EDGE_BYTES * edge_count) if edge_count else b""
        edges = [int.from_bytes(raw[EDGE_BYTES * i : EDGE_BYTES * (i + 1)], "little") for i in range(edge_count)]
        owner = [None] * edge_count
        for operation in operations:
            for position in range(operation.succ_start, operation.succ_start + operation.succ_count):
                owner[position] = operation.index
        indegree = [0] * h["vertex_count"]
        for position, successor in enumerate(edges):
            offset = h["edge_offset"] + EDGE_BYTES * position
            if successor >= h["vertex_count"]:
                raise LoadError(D.ERR_BAD_SUCCESSOR, position, offset)
            if successor == owner[position]:
                raise LoadError(D.ERR_SELF_EDGE, position, offset)
            indegree[successor] += 1
        return edges, indegree


_HEADER = {
    "magic": D.HDR_MAGIC_LSB,
    "version": D.HDR_VERSION_LSB,
    "vertex_count": D.HDR_VERTEX_COUNT_LSB,
    "edge_count": D.HDR_EDGE_COUNT_LSB,
    "buffer_count": D.HDR_BUFFER_COUNT_LSB,
    "root_start": D.HDR_ROOT_START_LSB,
    "root_count": D.HDR_ROOT_COUNT_LSB,
    "scratch_bytes": D.HDR_SCRATCH_BYTES_LSB,
    "vertex_offset": D.HDR_VERTEX_OFFSET_LSB,
    "edge_offset": D.HDR_EDGE_OFFSET_LSB,
    "image_bytes": D.HDR_IMAGE_BYTES_LSB,
}
