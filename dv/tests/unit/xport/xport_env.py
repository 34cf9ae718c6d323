"""Drivers, transport model and expected work requests for the transport interface bench."""

import logging
import random
from collections import deque

from cocotb.clock import Clock
from cocotb.triggers import Event, RisingEdge
from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamSink, AxiStreamSource

from mdo_defs import D

CTL_POOL = 64
BULK_POOL = 192
SCHED_COUNT = 64
RUN_BITS = 8
WR_SEND_INLINE = D.WR_SEND_INLINE
WR_READ = D.WR_RDMA_READ
WR_WRITE = D.WR_RDMA_WRITE
BEAT_BYTES = 128
PIECE = 2048
CHUNK_COUNT = 64


def field(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


def decode_wr(word):
    return {
        "opcode": field(word, 0, 8),
        "tag": field(word, 8, 8),
        "peer": field(word, 16, 16),
        "length": field(word, 32, 32),
        "local": field(word, 64, 64),
        "remote": field(word, 128, 64),
        "upper": field(word, 192, 64),
    }


def get_pieces(local, remote, length):
    """Pieces of a GET as the specification cuts them: at every 2 KB local boundary."""
    pieces = []
    while length > 0:
        room = PIECE - (local % PIECE)
        size = min(room, length)
        pieces.append((local, remote, size))
        local += size
        remote += size
        length -= size
    return pieces


def rdma_desc(sched, vertex, opcode, peer, length, addr_a, addr_b):
    value = sched << D.DSC_SCHED_LSB
    value |= vertex << D.DSC_VERTEX_LSB
    value |= opcode << D.DSC_OPCODE_LSB
    value |= peer << D.DSC_PEER_LSB
    value |= length << D.DSC_LENGTH_LSB
    value |= addr_a << D.DSC_ADDR_A_LSB
    value |= addr_b << D.DSC_ADDR_B_LSB
    return value


class Chunks:
    """The mover's chunk open flags as the architecture defines them: a chunk is open when its
    operand read is complete and the receive engine does not hold it, when that read failed, or
    when the chunk's schedule is aborting. Chunks not named by a test are complete."""

    def __init__(self):
        self.waiting = set()
        self.held = set()
        self.failed = set()
        self.sched = {}

    def flags(self, aborting):
        value = 0
        for chunk in range(CHUNK_COUNT):
            done = chunk not in self.waiting and chunk not in self.held
            if done or chunk in self.failed or (aborting >> self.sched.get(chunk, 0)) & 1:
                value |= 1 << chunk
        return value


class Port:
    """A valid/ready request port into the unit, fed from a queue."""

    def __init__(self, dut, valid, ready, fields):
        self.dut = dut
        self.valid = getattr(dut, valid)
        self.ready = getattr(dut, ready)
        self.fields = {name: getattr(dut, sig) for name, sig in fields.items() if hasattr(dut, sig)}
        self.queue = deque()
        self.current = None
        self.taken = []
        self.valid.value = 0

    def sample(self, cycle):
        if self.current is not None and int(self.ready.value):
            self.taken.append((cycle, self.current))
            self.current = None

    def drive(self):
        if self.current is None and self.queue:
            self.current = self.queue.popleft()
            for name, handle in self.fields.items():
                handle.value = self.current.get(name, 0)
        self.valid.value = int(self.current is not None)


class Sink:
    """A valid/ready output port of the unit, with a ready pattern."""

    def __init__(self, dut, valid, ready, fields, rng):
        self.valid = getattr(dut, valid)
        self.ready = getattr(dut, ready)
        self.fields = {name: getattr(dut, sig) for name, sig in fields.items()}
        self.items = []
        self.ready_p = 1.0
        self.stalled = False
        self.rng = rng
        self.ready.value = 0

    def sample(self, cycle):
        if int(self.valid.value) and int(self.ready.value):
            item = {name: int(h.value) for name, h in self.fields.items()}
            item["cycle"] = cycle
            self.items.append(item)

    def drive(self):
        go = not self.stalled and self.rng.random() < self.ready_p
        self.ready.value = int(go)


class Env:
    """The unit with its five streams on cocotbext-axi and Python drivers for the engine ports."""

    def __init__(self, dut, seed=1, stream_reset=True):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        d = dut
        logging.getLogger("cocotb.mdo_xport").setLevel(logging.WARNING)
        # Without a reset the stream models keep offering and taking through
        # one, as a transport that has not flushed would.
        reset = d.rst_n if stream_reset else None
        self.wr_sink = AxiStreamSink(AxiStreamBus.from_prefix(d, "m_axis_wr"), d.clk, reset,
                                     reset_active_level=False)
        self.ctl_sink = AxiStreamSink(AxiStreamBus.from_prefix(d, "m_axis_ctl"), d.clk, reset,
                                      reset_active_level=False)
        self.cpl_src = AxiStreamSource(AxiStreamBus.from_prefix(d, "s_axis_cpl"), d.clk, reset,
                                       reset_active_level=False)
        self.ctl_src = AxiStreamSource(AxiStreamBus.from_prefix(d, "s_axis_ctl"), d.clk, reset,
                                       reset_active_level=False)
        self.rxd_src = AxiStreamSource(AxiStreamBus.from_prefix(d, "s_axis_rxd"), d.clk, reset,
                                       reset_active_level=False)
        for stream in (self.wr_sink, self.ctl_sink, self.cpl_src, self.ctl_src, self.rxd_src):
            stream.log.setLevel(logging.WARNING)
        self.snd_ctl = Port(d, "snd_ctl_valid", "xp_snd_ctl_ready",
                            {"peer": "snd_ctl_peer", "sched": "snd_ctl_sched", "data": "snd_ctl_data",
                             "run": "snd_ctl_run"})
        self.rcv_ctl = Port(d, "rcv_ctl_valid", "xp_rcv_ctl_ready",
                            {"peer": "rcv_ctl_peer", "sched": "rcv_ctl_sched", "data": "rcv_ctl_data",
                             "run": "rcv_ctl_run"})
        self.rcv_rd = Port(d, "rcv_rd_valid", "xp_rcv_rd_ready", {
            "peer": "rcv_rd_peer", "sched": "rcv_rd_sched", "slot": "rcv_rd_slot",
            "remote": "rcv_rd_remote_addr", "local": "rcv_rd_local_addr", "bytes": "rcv_rd_bytes",
            "reduce": "rcv_rd_reduce", "chunk": "rcv_rd_chunk", "format": "rcv_rd_format",
            "operator": "rcv_rd_operator", "saturate": "rcv_rd_saturate", "run": "rcv_rd_run"})
        self.rdma = Port(d, "dsp_rdma_valid", "xp_dsp_ready", {"desc": "dsp_rdma_desc"})
        self.ports = (self.snd_ctl, self.rcv_ctl, self.rcv_rd, self.rdma)
        self.snd_msg = Sink(d, "xp_snd_msg_valid", "snd_msg_ready",
                            {"data": "xp_snd_msg_data", "peer": "xp_snd_msg_peer"}, self.rng)
        self.rcv_msg = Sink(d, "xp_rcv_msg_valid", "rcv_msg_ready",
                            {"data": "xp_rcv_msg_data", "peer": "xp_rcv_msg_peer"}, self.rng)
        self.rxd = Sink(d, "xp_rxd_valid", "mov_rxd_ready", {
            "data": "xp_rxd_data", "last": "xp_rxd_last", "addr": "xp_rxd_addr",
            "bytes": "xp_rxd_bytes", "sched": "xp_rxd_sched", "owner": "xp_rxd_owner",
            "id": "xp_rxd_id", "reduce": "xp_rxd_reduce", "chunk": "xp_rxd_chunk",
            "format": "xp_rxd_format", "operator": "xp_rxd_operator",
            "saturate": "xp_rxd_saturate"}, self.rng)
        self.cpl = Sink(d, "xp_cpl_valid", "rsv_xp_cpl_ready",
                        {"sched": "xp_cpl_sched", "vertex": "xp_cpl_vertex"}, self.rng)
        self.sinks = (self.snd_msg, self.rcv_msg, self.rxd, self.cpl)
        self.dones = []
        self.forwarded = []
        self.done_chunks = []
        self.aborts = []
        self.abort_runs = []
        self.runs = [0] * SCHED_COUNT
        self.bump_on_take = set()
        self.timeouts = []
        self.wdone_plan = []
        self.wrs = []
        self.beats = []
        self.aborting = 0
        self.pair_skew = 0
        self.load_ctl = 0
        self.load_bulk = 0
        self.outstanding = {}
        self.violations = []
        self.credit_load_at = None
        self.chunks = Chunks()
        self.chunk_drive = {}
        self.cpl_takes = []
        self.ctl_takes = []

    # ---------------------------------------------------------------- setup

    async def start(self, wr_timeout=0):
        d = self.dut
        d.rst_n.value = 0
        d.engine_ready.value = 0
        d.csr_ctl_credits.value = 0
        d.csr_bulk_credits.value = 0
        d.csr_credit_load.value = 0
        d.csr_wr_timeout.value = wr_timeout
        d.abt_aborting.value = 0
        d.hq_run_number.value = self.packed_runs()
        # every operand chunk counts as complete, so the port gate stays open
        d.mov_chunk_open_next.value = (1 << 64) - 1
        d.mov_wdone_valid.value = 0
        d.mov_wdone_owner.value = 0
        d.mov_wdone_id.value = 0
        d.mov_wdone_error.value = 0
        Clock(d.clk, 2, unit="ns").start()
        for _ in range(5):
            await RisingEdge(d.clk)
        d.rst_n.value = 1
        for _ in range(3):
            await RisingEdge(d.clk)
        assert int(d.xp_init_done.value) == 1, "table not ready after reset"
        # nothing is accepted before engine_ready
        await RisingEdge(d.clk)
        for name in ("s_axis_cpl_tready", "s_axis_ctl_tready", "s_axis_rxd_tready"):
            assert int(getattr(d, name).value) == 0, f"{name} high before engine_ready"
        d.engine_ready.value = 1
        import cocotb
        cocotb.start_soon(self._engine_loop())
        cocotb.start_soon(self._wr_monitor())
        cocotb.start_soon(self._ctl_monitor())
        for _ in range(3):
            await RisingEdge(d.clk)

    async def load_credits(self, ctl, bulk, expect_applied=True):
        d = self.dut
        idle = int(d.xp_idle.value)
        model_idle = not self.outstanding
        assert idle == int(model_idle), f"xp_idle {idle}, model idle {model_idle}"
        d.csr_ctl_credits.value = ctl
        d.csr_bulk_credits.value = bulk
        d.csr_credit_load.value = 1
        await RisingEdge(d.clk)
        d.csr_credit_load.value = 0
        if expect_applied:
            assert idle, "credit load expected while idle"
        if idle:
            self.load_ctl = min(ctl, CTL_POOL)
            self.load_bulk = min(bulk, BULK_POOL)

    def reset_model(self):
        """Forget every request and credit, as a reset of the unit does."""
        self.outstanding = {}
        self.load_ctl = 0
        self.load_bulk = 0

    async def cycles(self, n):
        for _ in range(n):
            await RisingEdge(self.dut.clk)

    async def wait_for(self, cond, limit=20000, what="condition"):
        for _ in range(limit):
            if cond():
                return
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"timed out waiting for {what}")

    # ---------------------------------------------------------------- engine side

    def packed_runs(self):
        return sum(run << (RUN_BITS * sched) for sched, run in enumerate(self.runs))

    def next_run(self, sched):
        self.runs[sched] = (self.runs[sched] + 1) % (1 << RUN_BITS)

    async def _engine_loop(self):
        d = self.dut
        while True:
            await RisingEdge(d.clk)
            self.cycle += 1
            for port in self.ports:
                taken = len(port.taken)
                port.sample(self.cycle)
                for _, item in port.taken[taken:]:
                    # record the run current at the handshake, then start the
                    # next run from the following cycle if the test asks for it
                    sched = item.get("sched")
                    if sched is None and "desc" in item:
                        sched = (item["desc"] >> D.DSC_SCHED_LSB) & (SCHED_COUNT - 1)
                    if sched is not None:
                        item["current_run"] = self.runs[sched]
                        if sched in self.bump_on_take:
                            self.next_run(sched)
            for sink in self.sinks:
                sink.sample(self.cycle)
            if int(d.s_axis_cpl_tvalid.value) and int(d.s_axis_cpl_tready.value):
                self.cpl_takes.append((self.cycle, (int(d.s_axis_cpl_tdata.value) >> 8) & 0xFF))
            if int(d.s_axis_ctl_tvalid.value) and int(d.s_axis_ctl_tready.value):
                self.ctl_takes.append((self.cycle, int(d.s_axis_ctl_tdata.value)))
            if int(d.xp_rcv_rd_done_valid.value):
                self.dones.append((self.cycle, int(d.xp_rcv_rd_done_slot.value),
                                   int(d.xp_rcv_rd_done_error.value)))
                self.forwarded.append(int(d.xp_rcv_rd_done_forwarded.value))
                if hasattr(d, "xp_rcv_rd_done_chunk"):
                    self.done_chunks.append(int(d.xp_rcv_rd_done_chunk.value))
            if int(d.xp_abort_valid.value):
                self.aborts.append((self.cycle, int(d.xp_abort_sched.value),
                                    int(d.xp_abort_error.value)))
                self.abort_runs.append(int(d.xp_abort_run.value))
            if int(d.xp_cnt_timeout.value):
                self.timeouts.append(self.cycle)
            for port in self.ports:
                port.drive()
            for sink in self.sinks:
                sink.drive()
            d.abt_aborting.value = self.aborting
            flags = self.chunks.flags(self.aborting)
            d.mov_chunk_open_next.value = flags
            self.chunk_drive[self.cycle] = flags
            d.hq_run_number.value = self.packed_runs()
            d.mov_wdone_valid.value = 0
            if self.wdone_plan and self.wdone_plan[0][0] <= self.cycle:
                _, owner, ident, error = self.wdone_plan.pop(0)
                d.mov_wdone_valid.value = 1
                d.mov_wdone_owner.value = owner
                d.mov_wdone_id.value = ident
                d.mov_wdone_error.value = error

    # ---------------------------------------------------------------- transport side

    async def _wr_monitor(self):
        while True:
            frame = await self.wr_sink.recv()
            wr = decode_wr(int.from_bytes(bytes(frame.tdata), "little"))
            wr["cycle"] = self.cycle
            tag = wr["tag"]
            if wr["upper"] != 0:
                self.violations.append(f"nonzero upper bits in {wr}")
            if tag in self.outstanding:
                self.violations.append(f"tag {tag} reused while outstanding")
            control = wr["opcode"] == WR_SEND_INLINE
            if control != (tag < CTL_POOL):
                self.violations.append(f"tag {tag} outside the pool of opcode {wr['opcode']}")
            self.outstanding[tag] = wr
            ctl_out = sum(1 for t in self.outstanding if t < CTL_POOL)
            bulk_out = len(self.outstanding) - ctl_out
            if ctl_out > self.load_ctl or bulk_out > self.load_bulk:
                self.violations.append(f"credits exceeded: {ctl_out}/{self.load_ctl} {bulk_out}/{self.load_bulk}")
            if control:
                wr["index"] = sum(1 for w in self.wrs if w["opcode"] == WR_SEND_INLINE)
                self._skew()
            self.wrs.append(wr)

    async def _ctl_monitor(self):
        while True:
            frame = await self.ctl_sink.recv()
            self.beats.append(int.from_bytes(bytes(frame.tdata), "little"))
            self._skew()

    def _skew(self):
        inline = sum(1 for w in self.wrs if w["opcode"] == WR_SEND_INLINE)
        self.pair_skew = max(self.pair_skew, abs(inline - len(self.beats)))

    async def complete(self, tag, status=0, opcode=None):
        """The transport's completion for a tag."""
        if opcode is None:
            opcode = self.outstanding[tag]["opcode"] if tag in self.outstanding else WR_READ
        self.outstanding.pop(tag, None)
        word = opcode | (tag << 8) | (status << 16)
        await self.cpl_src.send(AxiStreamFrame(word.to_bytes(32, "little")))

    async def respond(self, tag, length, fill=None):
        """Response beats of an RDMA read, tagged with its work request tag."""
        beats = max(1, -(-length // BEAT_BYTES))
        data = bytearray()
        for k in range(beats):
            value = fill(k) if fill else (tag << 16) | k
            data += value.to_bytes(BEAT_BYTES, "little")
        frame = AxiStreamFrame(bytes(data), tuser=tag)
        frame.tx_complete = Event()
        await self.rxd_src.send(frame)
        await frame.tx_complete.wait()
        # the completion may follow only once the last beat is taken
        while True:
            await RisingEdge(self.dut.clk)
            if int(self.dut.s_axis_rxd_tready.value):
                break

    async def message(self, data, peer):
        await self.ctl_src.send(AxiStreamFrame(data.to_bytes(64, "little"), tuser=peer))

    def pause(self, stream, pattern):
        stream.set_pause_generator(pattern)

    def wrs_of(self, opcode):
        return [w for w in self.wrs if w["opcode"] == opcode]

    def check_clean(self):
        assert not self.violations, "; ".join(self.violations[:5])
