"""Schedule loader tests: good loads, every rejection, rollback and capacity."""

import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from mdo_defs import D
from model.loader import ImageLoader, LoadContext, LoadError

VARIANT = int(os.environ.get("LOADER_VARIANT", "0"))

HEADER_BYTES = 128
BUFFER_BYTES = 16
VERTEX_BYTES = 32
EDGE_BYTES = 4
BLOCKS = D.BLOCK_COUNT

SCRATCH_BASE = 0x40_0000_0000
SCRATCH_SLICE = 0x10000
LOCAL_RANK = 2
COMM_OPCODES = (D.OPC_SEND, D.OPC_RECV, D.OPC_RECV_REDUCE, D.OPC_PUT, D.OPC_GET)

# Header words in order, each 32 bits
HEADER_ORDER = (
    "magic",
    "version",
    "vertex_count",
    "edge_count",
    "buffer_count",
    "root_start",
    "root_count",
    "scratch_bytes",
    "vertex_offset",
    "edge_offset",
    "image_bytes",
)


def align(value, unit=128):
    return (value + unit - 1) // unit * unit


class Image:
    """Small schedule image writer following the documented layout.

    Vertices are dicts of record fields plus `succ`, the successor list.
    Spans are laid out after the root span in vertex order unless a vertex
    overrides `succ_start` or `succ_count`. Gaps can be put before each
    array and padding after the last one.
    """

    def __init__(self, vertices, root, buffers=(), scratch_bytes=0):
        self.vertices = vertices
        self.root = list(root)
        self.buffers = list(buffers)
        self.scratch_bytes = scratch_bytes
        self.vertex_gap = 0
        self.edge_gap = 0
        self.tail = 0
        self.header = {}
        self.edge_override = {}

    def edges(self):
        edges = list(self.root)
        for vertex in self.vertices:
            edges.extend(vertex.get("succ", []))
        for index, value in self.edge_override.items():
            edges[index] = value
        return edges

    def fields(self):
        edges = self.edges()
        vertex_offset = align(HEADER_BYTES + BUFFER_BYTES * len(self.buffers)) + self.vertex_gap
        edge_offset = align(vertex_offset + VERTEX_BYTES * len(self.vertices)) + self.edge_gap
        fields = {
            "magic": D.IMG_MAGIC,
            "version": D.IMG_VERSION,
            "vertex_count": len(self.vertices),
            "edge_count": len(edges),
            "buffer_count": len(self.buffers),
            "root_start": 0,
            "root_count": len(self.root),
            "scratch_bytes": self.scratch_bytes,
            "vertex_offset": vertex_offset,
            "edge_offset": edge_offset,
            "image_bytes": edge_offset + EDGE_BYTES * len(edges) + self.tail,
        }
        fields.update(self.header)
        return fields, vertex_offset, edge_offset

    def encode(self):
        fields, vertex_offset, edge_offset = self.fields()
        edges = self.edges()
        size = max(fields["image_bytes"], edge_offset + EDGE_BYTES * len(edges), HEADER_BYTES)
        image = bytearray(size)
        for index, name in enumerate(HEADER_ORDER):
            image[4 * index : 4 * index + 4] = (fields[name] & 0xFFFFFFFF).to_bytes(4, "little")

        # buffer table
        for index, (addr, length, flags) in enumerate(self.buffers):
            offset = HEADER_BYTES + BUFFER_BYTES * index
            word = addr | length << 64 | flags << 96
            image[offset : offset + BUFFER_BYTES] = word.to_bytes(BUFFER_BYTES, "little")

        # vertex records
        start = len(self.root)
        for index, vertex in enumerate(self.vertices):
            count = len(vertex.get("succ", []))
            first = (
                vertex.get("opcode", D.OPC_NOP)
                | vertex.get("fmt", 0) << 4
                | vertex.get("op", 0) << 8
                | vertex.get("saturate", 0) << 12
                | vertex.get("any_source", 0) << 13
                | vertex.get("any_tag", 0) << 14
                | vertex.get("buf_a", 0) << 16
                | vertex.get("buf_b", 0) << 20
                | vertex.get("comm", 0) << 24
            )
            words = (
                first,
                vertex.get("rank", 0),
                vertex.get("tag", 0),
                vertex.get("length", 0),
                vertex.get("off_a", 0),
                vertex.get("off_b", 0),
                vertex.get("succ_start", start),
                vertex.get("succ_count", count),
            )
            offset = vertex_offset + VERTEX_BYTES * index
            for number, word in enumerate(words):
                image[offset + 4 * number : offset + 4 * number + 4] = (word & 0xFFFFFFFF).to_bytes(4, "little")
            start += count

        # edge array
        for index, successor in enumerate(edges):
            offset = edge_offset + EDGE_BYTES * index
            image[offset : offset + 4] = (successor & 0xFFFFFFFF).to_bytes(4, "little")
        return bytes(image)

    def length(self):
        return self.fields()[0]["image_bytes"]


# ---------------------------------------------------------------- graphs


def nop_graph(vertex_count, edge_count, rng):
    """NOP vertices where every vertex has an in-edge and no self-edge."""
    assert edge_count >= vertex_count
    roots = max(1, min(vertex_count, rng.randint(1, 8)))
    root = list(range(roots))
    succ = [[] for _ in range(vertex_count)]
    for target in range(roots, vertex_count):
        succ[rng.randrange(target)].append(target)
    extra = edge_count - vertex_count
    for _ in range(extra):
        source = rng.randrange(vertex_count)
        target = rng.randrange(vertex_count - 1)
        if target >= source:
            target += 1
        if vertex_count == 1:
            root.append(0)
        else:
            succ[source].append(target)
    return [{"succ": s} for s in succ], root


def operation_fields(rng, buffers):
    """A legal random operation for the buffer table of `standard_buffers`."""
    opcode = rng.randrange(7)
    fields = {"opcode": opcode, "tag": rng.getrandbits(32)}
    comm = rng.choice((0, 1, 3))
    entry = COMMS[comm]
    ranks = min(entry["size"], 16384 - entry["base"])
    rank = rng.choice([r for r in range(ranks) if r != entry["rank"]])
    local = [i for i, b in enumerate(buffers) if not b[2] & 2]
    remote = [i for i, b in enumerate(buffers) if b[2] & 2]

    def use(role, index, length):
        span = buffers[index][1] // 128
        offset = 128 * rng.randrange(max(1, span - (length + 127) // 128))
        fields["buf_" + role] = index
        fields["off_" + role] = offset

    if opcode == D.OPC_NOP:
        return fields
    fields["comm"] = comm
    fields["rank"] = rank
    length = rng.choice((1, 128, 1000, 4096))
    if opcode == D.OPC_RECV_REDUCE:
        formats = [0, 1, 2, 3, 4, 5] if VARIANT == 0 else [0, 5, 6, 7]
        fmt = rng.choice(formats)
        operators = [0, 2, 3] if VARIANT == 0 else [0, 1, 2, 3] + ([4, 5, 6] if fmt in (5, 7) else [])
        fields["fmt"] = fmt
        fields["op"] = rng.choice(operators)
        fields["saturate"] = rng.randrange(2)
        element = {0: 4, 1: 2, 2: 2, 3: 1, 4: 1, 5: 4, 6: 8, 7: 8}[fmt]
        length = 1024 * element
    if opcode in (D.OPC_RECV, D.OPC_RECV_REDUCE):
        fields["any_source"] = rng.randrange(2)
        fields["any_tag"] = rng.randrange(2)
        if fields["any_source"]:
            fields["rank"] = rng.getrandbits(16)
    if opcode == D.OPC_COPY:
        del fields["comm"], fields["rank"]
    fields["length"] = length
    if opcode in (D.OPC_SEND, D.OPC_RECV_REDUCE, D.OPC_PUT, D.OPC_GET, D.OPC_COPY):
        use("a", rng.choice(local), length)
    if opcode in (D.OPC_RECV, D.OPC_RECV_REDUCE, D.OPC_COPY):
        use("b", rng.choice(local), length)
    if opcode in (D.OPC_PUT, D.OPC_GET):
        use("b", rng.choice(remote), length)
    return fields


def standard_buffers():
    """Local, scratchpad, remote and high local buffers."""
    return [
        (0x0010_0000, 0x10000, 0),
        (0x0000_1000, 0x2000, 1),
        (0x8000_0000, 0x10000, 2),
        (0x1_2345_6780, 0x4000, 0),
        (0x0000_0000, 0x4000, 1),
    ]


COMMS = {
    0: {"valid": True, "size": 8, "rank": LOCAL_RANK, "base": 100},
    1: {"valid": True, "size": 4, "rank": LOCAL_RANK, "base": 3000},
    2: {"valid": False, "size": 8, "rank": LOCAL_RANK, "base": 200},
    3: {"valid": True, "size": 16, "rank": LOCAL_RANK, "base": 16370},
}


# ---------------------------------------------------------------- bench


class Pins:
    """DUT ports looked up once, with inputs written only when their value changes."""

    def __init__(self, dut):
        self._dut = dut
        self._driven = {}

    def __getattr__(self, name):
        handle = getattr(self._dut, name)
        setattr(self, name, handle)
        return handle

    def put(self, name, value):
        if self._driven.get(name) != value:
            self._driven[name] = value
            getattr(self, name).value = value

    def forget(self):
        """Drop the record of driven values after inputs were written directly."""
        self._driven.clear()


class LoaderBench:
    """Port-level models around the loader, stepped once per cycle."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.pins = Pins(dut)
        self.rng = random.Random(seed)
        self.cycle = 0
        self.memory = {}
        self.next_image_addr = 0x1000_0000
        self.fault_lines = set()
        self.rankmap = {index: self.rng.getrandbits(16) for index in range(16384)}

        # mover read client
        self.requests = deque()
        self.beat = None
        self.request_ready = 1
        self.max_reads = 0
        self.read_count = 0
        self.rd_latency = (2, 40)

        # resolver and dispatcher
        self.rsv_ready = 1
        self.dsp_ready = 1
        self.ready_rate = 0.8
        self.acks = deque()
        self.indeg = {}
        self.vertex_records = {}
        self.edges = {}
        self.links = {}
        self.sched = {}
        self.ops = {}
        self.log = []
        self.cnt_writes = []

        # commands and results
        self.command = None
        self.load_done = deque()
        self.unload_done = 0
        self.rewrite_done = 0
        self.rewrite_request = None

        # blocks owned by each loaded handle
        self.owned_vertex_blocks = {}
        self.owned_edge_blocks = {}
        self.loaded = {}

        self.comm_out = None
        self.peer_out = None

    def clear(self):
        """Forget every transaction in flight, as a reset does."""
        self.requests.clear()
        self.beat = None
        self.acks.clear()
        self.command = None
        self.rewrite_request = None
        self.load_done.clear()
        self.loaded.clear()
        self.owned_vertex_blocks.clear()
        self.owned_edge_blocks.clear()
        self.indeg.clear()

    async def reset(self):
        dut = self.dut
        dut.rst_n.value = 0
        for name in (
            "hq_load_valid",
            "hq_unload_valid",
            "mov_ldr_rd_req_ready",
            "mov_ldr_rd_valid",
            "mov_ldr_rd_last",
            "mov_ldr_rd_error",
            "rsv_ldr_ready",
            "rsv_indeg_ack_valid",
            "rsv_indeg_ack_first",
            "rsv_rewrite_valid",
            "dsp_op_wr_ready",
            "csr_comm_rd_enabled",
        ):
            getattr(dut, name).value = 0
        dut.hq_load_handle.value = 0
        dut.hq_load_addr.value = 0
        dut.hq_load_bytes.value = 0
        dut.hq_unload_handle.value = 0
        dut.rsv_rewrite_sched.value = 0
        dut.mov_ldr_rd_data.value = 0
        dut.csr_comm_rd_size.value = 0
        dut.csr_comm_rd_rank.value = 0
        dut.csr_comm_rd_base.value = 0
        dut.csr_rankmap_rd_peer.value = 0
        dut.csr_scratch_base.value = SCRATCH_BASE
        dut.csr_scratch_slice.value = SCRATCH_SLICE
        self.pins.forget()
        for _ in range(5):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        self.requests.clear()
        self.beat = None
        self.acks.clear()
        self.loaded.clear()
        self.owned_vertex_blocks.clear()
        self.owned_edge_blocks.clear()
        self.indeg.clear()

    def start(self):
        cocotb.start_soon(self.step_loop())

    # memory

    def place(self, data, align_to=128, offset=0):
        addr = align(self.next_image_addr, align_to) + offset
        self.memory[addr] = data
        self.next_image_addr = align(addr + len(data) + 4096, 4096)
        return addr

    def read(self, addr, length):
        for base, data in self.memory.items():
            if base <= addr < base + len(data) + 4096:
                chunk = data[addr - base : addr - base + length]
                return chunk + bytes(length - len(chunk))
        return bytes(length)

    # per-cycle models

    async def step_loop(self):
        dut = self.pins
        edge = RisingEdge(dut.clk)
        settled = ReadOnly()
        while True:
            await edge
            self.cycle += 1
            self.drive()
            await settled
            if int(dut.rst_n.value):
                self.sample()
            else:
                for name in ("ldr_load_ready", "ldr_unload_ready", "ldr_rewrite_ready", "ldr_rd_ready"):
                    assert not int(getattr(dut, name).value), f"{name} high in reset"

    def drive(self):
        put = self.pins.put
        rng = self.rng

        # mover
        put("mov_ldr_rd_req_ready", self.request_ready)
        if self.beat is not None:
            put("mov_ldr_rd_valid", 1)
            put("mov_ldr_rd_data", self.beat[0])
            put("mov_ldr_rd_last", self.beat[1])
            put("mov_ldr_rd_error", self.beat[2])
        else:
            put("mov_ldr_rd_valid", 0)
            put("mov_ldr_rd_data", rng.getrandbits(64))

        # lookups answer one cycle after the request
        if self.comm_out is not None:
            entry = COMMS.get(self.comm_out, {"valid": False, "size": 0, "rank": 0, "base": 0})
            put("csr_comm_rd_enabled", int(entry["valid"]))
            put("csr_comm_rd_size", entry["size"])
            put("csr_comm_rd_rank", entry["rank"])
            put("csr_comm_rd_base", entry["base"])
        else:
            put("csr_comm_rd_enabled", rng.randrange(2))
            put("csr_comm_rd_size", rng.getrandbits(16))
            put("csr_comm_rd_rank", rng.getrandbits(16))
            put("csr_comm_rd_base", rng.getrandbits(14))
        if self.peer_out is not None:
            put("csr_rankmap_rd_peer", self.rankmap[self.peer_out])
        else:
            put("csr_rankmap_rd_peer", rng.getrandbits(16))

        # resolver, dispatcher
        put("rsv_ldr_ready", self.rsv_ready)
        put("dsp_op_wr_ready", self.dsp_ready)
        if self.acks and self.acks[0][0] <= self.cycle:
            put("rsv_indeg_ack_valid", 1)
            put("rsv_indeg_ack_first", self.acks[0][1])
            self.acks.popleft()
        else:
            put("rsv_indeg_ack_valid", 0)
            put("rsv_indeg_ack_first", rng.randrange(2))

        # host queue commands
        if self.command is not None:
            kind, handle, addr, length = self.command
            put("hq_load_valid", int(kind == "load"))
            put("hq_unload_valid", int(kind == "unload"))
            put("hq_load_handle", handle)
            put("hq_unload_handle", handle)
            put("hq_load_addr", addr)
            put("hq_load_bytes", length)
        else:
            put("hq_load_valid", 0)
            put("hq_unload_valid", 0)
        if self.rewrite_request is not None:
            put("rsv_rewrite_valid", 1)
            put("rsv_rewrite_sched", self.rewrite_request)
        else:
            put("rsv_rewrite_valid", 0)

    def sample(self):
        dut = self.pins
        rng = self.rng

        # read requests
        if int(dut.ldr_rd_req_valid.value) and self.request_ready:
            addr = int(dut.ldr_rd_req_addr.value)
            length = int(dut.ldr_rd_req_bytes.value)
            assert addr % 128 == 0, f"read address {addr:#x} not aligned"
            assert 1 <= length <= 2048, f"read of {length} bytes"
            assert addr % 2048 + length <= 2048, f"read {addr:#x}+{length} crosses 2 KB"
            beats = (length + 127) // 128
            error = any((addr + 128 * k) in self.fault_lines for k in range(beats))
            due = self.cycle + rng.randint(*self.rd_latency)
            self.requests.append([addr, beats, error, due, 0])
            self.read_count += 1
        self.max_reads = max(self.max_reads, len(self.requests))
        self.request_ready = int(len(self.requests) < 32 and rng.random() < 0.9)

        # read data
        if self.beat is not None and int(dut.ldr_rd_ready.value):
            request = self.requests[0]
            request[4] += 1
            if request[4] == request[1]:
                self.requests.popleft()
            self.beat = None
        if self.beat is None and self.requests and self.requests[0][3] <= self.cycle and rng.random() < 0.85:
            addr, beats, error, _, done = self.requests[0]
            line = addr + 128 * done
            data = int.from_bytes(self.read(line, 128), "little")
            self.beat = (data, int(done + 1 == beats), int(error))

        # lookups
        self.comm_out = int(dut.ldr_comm_rd_id.value) if int(dut.ldr_comm_rd_valid.value) else None
        self.peer_out = int(dut.ldr_rankmap_rd_index.value) if int(dut.ldr_rankmap_rd_valid.value) else None

        # resolver writes
        if self.rsv_ready:
            if int(dut.ldr_vtx_wr_valid.value):
                vertex = int(dut.ldr_vtx_wr_vertex.value)
                record = (
                    int(dut.ldr_vtx_wr_sched.value),
                    int(dut.ldr_vtx_wr_edge_start.value),
                    int(dut.ldr_vtx_wr_edge_count.value),
                )
                self.vertex_records[vertex] = record
                self.indeg[vertex] = 0
                self.log.append(("vtx", vertex, record))
            if int(dut.ldr_edge_wr_valid.value):
                addr = int(dut.ldr_edge_wr_addr.value)
                vertex = int(dut.ldr_edge_wr_vertex.value)
                assert int(dut.ldr_indeg_valid.value), "edge_wr without indeg"
                assert int(dut.ldr_indeg_vertex.value) == vertex
                self.edges[addr] = vertex
                self.indeg[vertex] = self.indeg.get(vertex, 0) + 1
                due = max(self.cycle + rng.randint(1, 5), self.acks[-1][0] if self.acks else 0)
                self.acks.append((due, int(self.indeg[vertex] == 1)))
                self.log.append(("edge", addr, vertex))
            if int(dut.ldr_link_wr_valid.value):
                block = int(dut.ldr_link_wr_block.value)
                self.links[block] = int(dut.ldr_link_wr_next.value)
                self.log.append(("link", block, self.links[block]))
            if int(dut.ldr_sched_wr_valid.value):
                handle = int(dut.ldr_sched_wr_handle.value)
                self.sched[handle] = (
                    int(dut.ldr_sched_wr_vertex_count.value),
                    int(dut.ldr_sched_wr_root_start.value),
                    int(dut.ldr_sched_wr_root_count.value),
                )
                self.log.append(("sched", handle, self.sched[handle]))
            if int(dut.ldr_cnt_wr_valid.value):
                self.cnt_writes.append(int(dut.ldr_cnt_wr_vertex.value))
        self.rsv_ready = int(rng.random() < self.ready_rate)

        # operation records
        if self.dsp_ready and int(dut.ldr_op_wr_valid.value):
            vertex = int(dut.ldr_op_wr_vertex.value)
            self.ops[vertex] = int(dut.ldr_op_wr_data.value)
            self.log.append(("op", vertex))
        self.dsp_ready = int(rng.random() < self.ready_rate)

        # commands
        if self.command is not None:
            kind = self.command[0]
            if kind == "load" and int(dut.ldr_load_ready.value):
                self.command = None
            elif kind == "unload" and int(dut.ldr_unload_ready.value):
                self.command = None
        if self.rewrite_request is not None and int(dut.ldr_rewrite_ready.value):
            self.rewrite_request = None
        if int(dut.ldr_load_done_valid.value):
            self.load_done.append(
                (
                    int(dut.ldr_load_done_handle.value),
                    int(dut.ldr_load_done_error.value),
                    int(dut.ldr_load_done_detail.value),
                )
            )
        self.unload_done += int(dut.ldr_unload_done_valid.value)
        self.rewrite_done += int(dut.ldr_rewrite_done.value)

    # commands

    async def wait_until(self, predicate, limit, what):
        for _ in range(limit):
            if predicate():
                return
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"timeout waiting for {what}")

    def free_blocks(self):
        vertex = BLOCKS - sum(len(b) for b in self.owned_vertex_blocks.values())
        edge = BLOCKS - sum(len(b) for b in self.owned_edge_blocks.values())
        return vertex, edge

    def context(self, handle, addr, length):
        free_vertex, free_edge = self.free_blocks()
        return LoadContext(
            variant=VARIANT,
            handle=handle,
            image_addr=addr,
            load_bytes=length,
            free_vertex_blocks=free_vertex,
            free_edge_blocks=free_edge,
            scratch_base=SCRATCH_BASE,
            scratch_slice=SCRATCH_SLICE,
            comms=COMMS,
            rankmap=self.rankmap,
        )

    def expect(self, handle, addr, length):
        """Reference result: (error, detail, schedule or None)."""
        if addr % 128 or length < 128:
            return D.ERR_BAD_LAYOUT, 0, None
        fault = None
        for line in sorted(self.fault_lines):
            if addr <= line < addr + length:
                fault = (line - addr) // 2048 * 2048
                break
        loader = ImageLoader(self.read)
        try:
            schedule = loader.load(self.context(handle, addr, length), fault=fault)
            result = (D.ERR_NONE, 0, schedule)
            position = None
        except LoadError as error:
            result = (error.code, error.detail, None)
            position = error.position

        # The buffer entry check for SCRATCH together with REMOTE is not in
        # the model, so it is applied here in stream order.
        header = int.from_bytes(self.read(addr, 128), "little")
        buffer_count = header >> D.HDR_BUFFER_COUNT_LSB & 0xFFFFFFFF
        for index in range(min(buffer_count, 16)):
            entry_position = 128 + 16 * index
            word = int.from_bytes(self.read(addr + entry_position, 16), "little")
            flags = word >> D.BUFE_FLAGS_LSB
            if word % 128 == 0 and flags & 3 == 3:
                if position is None or entry_position < position or (
                    entry_position == position and result[0] == D.ERR_NO_SCRATCH
                ):
                    return D.ERR_BAD_BUFFER, index, None
                break
        return result

    async def load(self, handle, image, align_to=128, offset=0, length=None, addr=None):
        """Load an image, check the result against the model and the tables."""
        data = image.encode() if isinstance(image, Image) else image
        if addr is None:
            addr = self.place(data, align_to, offset)
        if length is None:
            length = image.length() if isinstance(image, Image) else len(data)
        error, detail, schedule = self.expect(handle, addr, length)
        self.log = []
        self.ops = {}
        self.command = ("load", handle, addr, length)
        # allow about four times the slowest fetch rate seen, 0.14 cycles per byte
        limit = min(400000, 2000 + length // 2)
        await self.wait_until(lambda: self.load_done, limit, f"load of handle {handle}")
        done_handle, done_error, done_detail = self.load_done.popleft()
        assert done_handle == handle, f"done for handle {done_handle}, expected {handle}"
        assert (done_error, done_detail) == (error, detail), (
            f"handle {handle}: got error {done_error:#x} detail {done_detail}, "
            f"expected {error:#x} detail {detail} log {self.log[:12]}"
        )
        assert not self.acks, "acknowledgments still owed at load done"
        if error == D.ERR_NONE:
            self.check_tables(handle, schedule)
        else:
            assert not any(entry[0] == "sched" for entry in self.log), "failed load wrote its schedule"
        return done_error, done_detail

    async def unload(self, handle):
        before = self.unload_done
        self.command = ("unload", handle, 0, 0)
        await self.wait_until(lambda: self.unload_done > before, 1000, f"unload of {handle}")
        self.loaded.pop(handle, None)
        self.owned_vertex_blocks.pop(handle, None)
        self.owned_edge_blocks.pop(handle, None)

    async def rewrite(self, handle):
        before = self.rewrite_done
        self.cnt_writes = []
        self.rewrite_request = handle
        limit = 1000 + 5 * len(self.loaded[handle])
        await self.wait_until(lambda: self.rewrite_done > before, limit, f"rewrite of {handle}")
        expected = sorted(self.loaded[handle])
        assert sorted(self.cnt_writes) == expected, f"rewrite of {handle} wrote the wrong counters"

    # table checks

    def check_tables(self, handle, schedule):
        vertex_writes = [entry for entry in self.log if entry[0] == "vtx"]
        assert len(vertex_writes) == schedule.vertex_count, "one vertex write per vertex"
        physical = [entry[1] for entry in vertex_writes]

        # vertex relocation keeps the offset inside a block
        blocks = {}
        for index, vertex in enumerate(physical):
            assert vertex % 16 == index % 16, f"vertex {index} at {vertex} breaks its block offset"
            assert vertex < 16 * BLOCKS
            blocks.setdefault(index // 16, set()).add(vertex // 16)
        vertex_blocks = set()
        for logical, used in blocks.items():
            assert len(used) == 1, f"logical vertex block {logical} maps to {used}"
            vertex_blocks |= used
        assert len(vertex_blocks) == len(blocks), "two logical vertex blocks share a block"

        # every write precedes every edge, then sched last
        kinds = [entry[0] for entry in self.log if entry[0] in ("vtx", "edge", "sched")]
        first_edge = kinds.index("edge") if "edge" in kinds else len(kinds)
        assert "vtx" not in kinds[first_edge:], "vertex write after an edge write"
        assert kinds[-1] == "sched", "schedule write is not last"

        # schedule record
        vertex_count, root_start, root_count = self.sched[handle]
        assert vertex_count == schedule.vertex_count and root_count == schedule.root_count

        def walk(start, count):
            addresses = []
            position = start
            for number in range(count):
                addresses.append(position)
                position += 1
                if position % 64 == 0 and number + 1 < count:
                    position = self.links[position // 64 - 1] * 64
            return addresses

        edge_blocks = set()
        edge_writes = {entry[1]: entry[2] for entry in self.log if entry[0] == "edge"}
        assert len(edge_writes) == schedule.edge_count, "one edge write per edge"

        def check_span(name, start, count, successors):
            for position, successor in zip(walk(start, count), successors):
                assert position in edge_writes, f"{name}: edge address {position} never written"
                assert edge_writes[position] == physical[successor], f"{name}: edge {position} not relocated"
                edge_blocks.add(position // 64)

        check_span("root", root_start, root_count, schedule.root())
        for index, operation in enumerate(schedule.operations):
            owner, start, count = self.vertex_records[physical[index]]
            assert owner == handle and count == operation.succ_count
            check_span(f"vertex {index}", start, count, schedule.successors(index))
        assert len(edge_blocks) == -(-schedule.edge_count // 64), "edge blocks not packed"

        # in-degrees
        for index, vertex in enumerate(physical):
            assert self.indeg[vertex] == schedule.indegree[index], f"vertex {index} in-degree"

        # operation records
        for index, operation in enumerate(schedule.operations):
            record = self.ops[physical[index]]
            expected = (
                operation.opcode << D.OPR_OPCODE_LSB
                | operation.fmt << D.OPR_FORMAT_LSB
                | operation.op << D.OPR_OPERATOR_LSB
                | int(operation.saturate) << D.OPR_SATURATE_BIT
                | int(operation.any_source) << D.OPR_ANY_SOURCE_BIT
                | int(operation.any_tag) << D.OPR_ANY_TAG_BIT
                | operation.comm << D.OPR_COMM_LSB
                | operation.rank << D.OPR_RANK_LSB
                | operation.peer << D.OPR_PEER_LSB
                | operation.tag << D.OPR_TAG_LSB
                | operation.length << D.OPR_LENGTH_LSB
                | (operation.addr_a >> 7) << D.OPR_ADDR_A_LSB
                | (operation.addr_b >> 7) << D.OPR_ADDR_B_LSB
                | (LOCAL_RANK if operation.opcode in COMM_OPCODES else 0) << D.OPR_LOCAL_RANK_LSB
            )
            assert record == expected, f"vertex {index} operation record {record:#x} expected {expected:#x}"

        # no block is shared with another loaded schedule
        for other, owned in self.owned_vertex_blocks.items():
            assert not owned & vertex_blocks, f"vertex blocks shared with handle {other}"
        for other, owned in self.owned_edge_blocks.items():
            assert not owned & edge_blocks, f"edge blocks shared with handle {other}"
        self.owned_vertex_blocks[handle] = vertex_blocks
        self.owned_edge_blocks[handle] = edge_blocks
        self.loaded[handle] = physical


async def setup(dut, seed):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    bench = LoaderBench(dut, seed)
    await bench.reset()
    bench.start()
    for _ in range(3):
        await RisingEdge(dut.clk)
    return bench


def good_image(rng, vertex_count, edge_count, operations=True):
    vertices, root = nop_graph(vertex_count, edge_count, rng)
    buffers = standard_buffers()
    if operations:
        for vertex in vertices:
            vertex.update(operation_fields(rng, buffers))
    return Image(vertices, root, buffers, scratch_bytes=0x8000)


# ---------------------------------------------------------------- tests


@cocotb.test()
async def good_loads(dut):
    """Mixed operations, relocation, spans across blocks, gaps and padding."""
    bench = await setup(dut, 11)
    rng = bench.rng
    shapes = [(1, 1), (17, 40), (100, 300), (64, 65), (300, 1500), (33, 200)]
    for handle, (vertex_count, edge_count) in enumerate(shapes):
        image = good_image(rng, vertex_count, edge_count)
        image.vertex_gap = 128 * rng.randrange(20)
        image.edge_gap = 128 * rng.randrange(20)
        image.tail = rng.randrange(3000)
        dut._log.info("load %d: %d vertices, %d edges", handle, vertex_count, edge_count)
        error, _ = await bench.load(handle, image, offset=128 * rng.randrange(16))
        assert error == D.ERR_NONE

    # a vertex with a long span that crosses several edge blocks
    vertices = [{"succ": [1] * 200}, {"succ": []}, {"succ": [0]}]
    error, _ = await bench.load(10, Image(vertices, [2]))
    assert error == D.ERR_NONE
    dut._log.info("good loads checked, streaming peak of %d reads", bench.max_reads)
    assert bench.max_reads >= 4, "fetch does not keep reads outstanding"

    # counter rewrite and unload
    for handle in (4, 10):
        await bench.rewrite(handle)
        dut._log.info("rewrite of handle %d checked", handle)
    for handle in list(bench.loaded):
        await bench.unload(handle)
    error, _ = await bench.load(5, good_image(rng, 500, 2000))
    assert error == D.ERR_NONE


def rejection_cases(rng):
    """Images that must fail, each as (name, image, load options)."""
    cases = []

    def base(vertex_count=8, edge_count=20):
        return good_image(rng, vertex_count, edge_count)

    def with_header(name, **fields):
        image = base()
        image.header.update(fields)
        cases.append((name, image, {}))

    # header
    with_header("magic", magic=0x12345678)
    with_header("version", version=2)
    image = base()
    length = image.length()
    image.header["image_bytes"] = length + 128
    cases.append(("layout image bytes", image, {"length": length}))
    with_header("layout vertex offset", vertex_offset=256 + 64)
    with_header("layout edge overlap", edge_offset=128)
    with_header("vertex limit zero", vertex_count=0)
    image = base()
    image.header.update(vertex_count=16385)
    image.edge_gap = align(16385 * 32)
    cases.append(("vertex limit", image, {}))
    image = base()
    image.header.update(edge_count=65537)
    image.tail = 65537 * 4
    cases.append(("edge limit", image, {}))
    image = base()
    image.header.update(buffer_count=17)
    image.vertex_gap = 512
    cases.append(("buffer count", image, {}))
    with_header("root start", root_start=1)
    with_header("root count", root_count=1000)
    with_header("scratch unaligned", scratch_bytes=0x8040)
    with_header("scratch too big", scratch_bytes=SCRATCH_SLICE + 128)

    # buffer table
    image = base()
    image.buffers[2] = (0x8000_0040, 0x1000, 2)
    cases.append(("buffer align", image, {}))
    image = base()
    image.buffers[3] = (0x1000, 0x1000, 3)
    cases.append(("buffer scratch remote", image, {}))
    image = base()
    image.buffers[4] = (0x7000, 0x1080, 1)
    cases.append(("buffer scratch outside", image, {}))

    # vertices
    def vertex_case(name, index, **fields):
        image = base()
        vertex = image.vertices[index]
        for key in ("fmt", "op", "saturate", "any_source", "any_tag", "buf_a", "buf_b", "off_a", "off_b"):
            vertex.pop(key, None)
        vertex.update(fields)
        cases.append((name, image, {}))

    vertex_case("opcode", 3, opcode=7)
    vertex_case("wildcard on send", 2, opcode=D.OPC_SEND, any_tag=1, comm=0, rank=1, length=128)
    vertex_case("comm", 4, opcode=D.OPC_SEND, comm=2, rank=1, length=128)
    vertex_case("rank size", 5, opcode=D.OPC_PUT, comm=1, rank=4, length=128, buf_b=2)
    vertex_case("rank local", 1, opcode=D.OPC_RECV, comm=0, rank=LOCAL_RANK, length=128, buf_b=0)
    vertex_case("rank map", 6, opcode=D.OPC_GET, comm=3, rank=14, length=128, buf_b=2)
    bad_format = 6 if VARIANT == 0 else 1
    vertex_case("format", 2, opcode=D.OPC_RECV_REDUCE, comm=0, rank=1, fmt=bad_format, length=128)
    bad_operator = {"fmt": 0, "op": 1} if VARIANT == 0 else {"fmt": 6, "op": 4}
    vertex_case("operator", 7, opcode=D.OPC_RECV_REDUCE, comm=0, rank=1, length=128, **bad_operator)
    good_format = 1 if VARIANT == 0 else 6
    vertex_case("element", 0, opcode=D.OPC_RECV_REDUCE, comm=0, rank=1, fmt=good_format, length=129)
    vertex_case("buffer index", 3, opcode=D.OPC_SEND, comm=0, rank=1, length=128, buf_a=9)
    vertex_case("buffer remote", 3, opcode=D.OPC_COPY, length=128, buf_a=0, buf_b=2)
    vertex_case("buffer local", 5, opcode=D.OPC_PUT, comm=0, rank=1, length=128, buf_a=0, buf_b=3)
    vertex_case("offset align", 4, opcode=D.OPC_COPY, length=128, buf_a=0, buf_b=0, off_b=64)
    vertex_case("length zero", 1, opcode=D.OPC_SEND, comm=0, rank=1, length=0)
    vertex_case("length range", 6, opcode=D.OPC_COPY, length=0x100, buf_a=1, buf_b=0, off_a=0x1F80)
    vertex_case("span start", 3, succ_start=0xFFFF)
    image = base()
    image.vertices[7]["succ_count"] = len(image.vertices[7]["succ"]) + 1
    cases.append(("span past end", image, {}))
    image = base()
    image.tail = 4
    image.header["edge_count"] = len(image.edges()) + 1
    cases.append(("span short", image, {}))

    # edges
    image = base()
    image.edge_override[5] = 8
    cases.append(("successor", image, {}))
    vertices = [{"succ": [1]}, {"succ": [2, 1]}, {"succ": []}]
    cases.append(("self edge", Image(vertices, [0]), {}))
    vertices = [{"succ": [1]}, {"succ": [0]}, {"succ": []}]
    cases.append(("unreached", Image(vertices, [0]), {}))

    # load command
    cases.append(("load unaligned", base(), {"offset": 64}))
    cases.append(("load short", base(), {"length": 100}))
    return cases


@cocotb.test()
async def rejections(dut):
    """Every rejection code with its detail, then a good load after each."""
    bench = await setup(dut, 23)
    rng = bench.rng
    seen = set()
    for name, image, options in rejection_cases(rng):
        error, detail = await bench.load(0, image, **options)
        dut._log.info("%s: error %#x detail %d", name, error, detail)
        assert error != D.ERR_NONE, f"{name} was accepted"
        seen.add(error)

    # space checks need most blocks taken
    error, _ = await bench.load(1, good_image(rng, 16000, 16000, operations=False))
    assert error == D.ERR_NONE
    error, _ = await bench.load(2, good_image(rng, 89 * 16, 89 * 16, operations=False))
    seen.add(error)
    free_vertex, free_edge = bench.free_blocks()
    error, _ = await bench.load(2, good_image(rng, 80, (free_edge + 1) * 64, operations=False))
    seen.add(error)
    await bench.unload(1)

    # fetch errors in the header, the vertex array, the edge array and the padding
    for place in ("header", "vertices", "edges", "padding"):
        image = good_image(rng, 200, 900)
        image.tail = 2048
        data = image.encode()
        fields = image.fields()[0]
        addr = bench.place(data, 2048)
        line = {
            "header": 0,
            "vertices": fields["vertex_offset"] + 128 * 20,
            "edges": fields["edge_offset"] + 128 * 10,
            "padding": fields["image_bytes"] - 128,
        }[place]
        bench.fault_lines = {addr + line // 128 * 128}
        error, detail = await bench.load(3, data, addr=addr, length=fields["image_bytes"])
        dut._log.info("fetch error in %s: error %#x detail %d", place, error, detail)
        seen.add(error)
        bench.fault_lines = set()
        error, _ = await bench.load(3, good_image(rng, 50, 100))
        assert error == D.ERR_NONE
        await bench.unload(3)

    expected = {
        D.ERR_BAD_MAGIC,
        D.ERR_BAD_VERSION,
        D.ERR_BAD_LAYOUT,
        D.ERR_VERTEX_LIMIT,
        D.ERR_EDGE_LIMIT,
        D.ERR_NO_VERTEX_SPACE,
        D.ERR_NO_EDGE_SPACE,
        D.ERR_BAD_SUCCESSOR,
        D.ERR_SELF_EDGE,
        D.ERR_BAD_SPAN,
        D.ERR_BAD_OPCODE,
        D.ERR_BAD_FORMAT,
        D.ERR_BAD_OPERATOR,
        D.ERR_BAD_COMM,
        D.ERR_BAD_RANK,
        D.ERR_BAD_ALIGN,
        D.ERR_BAD_LENGTH,
        D.ERR_BAD_BUFFER,
        D.ERR_NO_SCRATCH,
        D.ERR_UNREACHED,
        D.ERR_FETCH,
    }
    missing = expected - seen
    assert not missing, f"codes never produced: {sorted(hex(code) for code in missing)}"
    dut._log.info("all %d rejection codes seen", len(expected))


@cocotb.test()
async def rollback(dut):
    """A load that fails late returns its blocks, so a load that needs all of them fits."""
    bench = await setup(dut, 31)
    rng = bench.rng
    error, _ = await bench.load(0, good_image(rng, 1024, 4096, operations=False))
    assert error == D.ERR_NONE

    # fail on the very last edge
    vertices, root = nop_graph(16384, 65536, rng)
    failing = Image(vertices, root)
    last = 65535
    owner = max(i for i, v in enumerate(vertices) if v["succ"])
    failing.edge_override[last] = owner
    error, detail = await bench.load(1, failing)
    dut._log.info("late failure: error %#x detail %d", error, detail)
    assert error == D.ERR_SELF_EDGE and detail == last

    # fail in the vertex array after allocation
    vertices[9000]["succ_start"] = 1
    error, detail = await bench.load(1, Image(vertices, root))
    assert (error, detail) == (D.ERR_BAD_SPAN, 9000)
    del vertices[9000]["succ_start"]

    error, _ = await bench.load(1, Image(vertices, root))
    assert error == D.ERR_NONE, "a load that needs every free block was refused"
    dut._log.info("full load after rollback succeeded")


@cocotb.test()
async def uniform_capacity(dut):
    """64 schedules of 256 vertices and 1,024 edges all fit."""
    bench = await setup(dut, 41)
    rng = bench.rng
    bench.rd_latency = (20, 60)
    for handle in range(64):
        error, _ = await bench.load(handle, good_image(rng, 256, 1024, operations=handle % 8 == 0))
        assert error == D.ERR_NONE, f"schedule {handle} refused"
    dut._log.info("64 uniform schedules loaded")
    await bench.unload(17)
    error, _ = await bench.load(17, good_image(rng, 256, 1024, operations=False))
    assert error == D.ERR_NONE


@cocotb.test()
async def uneven_capacity(dut):
    """Uneven schedules summing to 16,384 vertices and 65,536 edges all fit."""
    bench = await setup(dut, 53)
    rng = bench.rng
    count = 64
    vertex_sizes = [1 + rng.randrange(400) for _ in range(count)]
    scale = (16384 - count) / sum(vertex_sizes)
    vertex_sizes = [1 + int((size - 1) * scale) for size in vertex_sizes]
    vertex_sizes[0] += 16384 - sum(vertex_sizes)
    edge_sizes = [size + rng.randrange(1 + 3 * size) for size in vertex_sizes]
    spare = 65536 - sum(edge_sizes)
    assert spare >= 0
    for index in range(count):
        share = spare // (count - index)
        edge_sizes[index] += share
        spare -= share
    assert sum(vertex_sizes) == 16384 and sum(edge_sizes) == 65536
    rounding = sum(-(-v // 16) * 16 - v for v in vertex_sizes)
    dut._log.info("vertex rounding waste %d vertices", rounding)
    for handle in range(count):
        error, _ = await bench.load(handle, good_image(rng, vertex_sizes[handle], edge_sizes[handle], False))
        assert error == D.ERR_NONE, f"schedule {handle} refused"
    free_vertex, free_edge = bench.free_blocks()
    dut._log.info("uneven set loaded, %d vertex and %d edge blocks left", free_vertex, free_edge)

    # an exact fit in what is left, then one block too many
    await bench.unload(63)
    free_vertex, free_edge = bench.free_blocks()
    error, _ = await bench.load(63, good_image(rng, 16 * free_vertex, 64 * free_edge, False))
    assert error == D.ERR_NONE
    await bench.unload(62)
    free_vertex, free_edge = bench.free_blocks()
    error, _ = await bench.load(62, good_image(rng, 16 * free_vertex + 1, 64 * free_edge, False))
    assert error == D.ERR_NO_VERTEX_SPACE
    error, _ = await bench.load(62, good_image(rng, 16 * free_vertex, 64 * free_edge + 1, False))
    assert error == D.ERR_NO_EDGE_SPACE


@cocotb.test()
async def reset_mid_load(dut):
    """A reset while a load streams frees everything, and a load right after it works."""
    bench = await setup(dut, 61)
    rng = bench.rng
    error, _ = await bench.load(0, good_image(rng, 2000, 8000, operations=False))
    assert error == D.ERR_NONE

    # reset while the next load is in its vertex array
    image = good_image(rng, 14000, 20000, operations=False)
    addr = bench.place(image.encode())
    bench.command = ("load", 1, addr, image.length())
    for _ in range(9000):
        await RisingEdge(dut.clk)
    assert not bench.load_done, "load finished before the reset"
    dut.rst_n.value = 0
    for _ in range(4):
        await RisingEdge(dut.clk)
    bench.clear()
    dut.rst_n.value = 1
    dut._log.info("reset in mid-load released")

    # present a load in the first cycle after the reset, then fill every block
    error, _ = await bench.load(2, good_image(rng, 16384, 16384, operations=False))
    assert error == D.ERR_NONE
    error, _ = await bench.load(3, good_image(rng, 1024, 4096, operations=False))
    assert error == D.ERR_NONE, "blocks taken before the reset were not returned"
    dut._log.info("full capacity after reset")
