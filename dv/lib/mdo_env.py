"""Top-level testbench environment for mdo_coe_top."""

import heapq
import logging
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, First, RisingEdge, SimTimeoutError, Timer, with_timeout
from cocotb.utils import get_sim_time
from cocotbext.axi import (
    AxiBus,
    AxiLiteBus,
    AxiLiteMaster,
    AxiResp,
    AxiStreamBus,
    AxiStreamSink,
    AxiStreamSource,
)
from cocotbext.axi.axi_slave import AxiSlaveRead, AxiSlaveWrite
from cocotbext.axi.memory import Memory

from mdo_clock import ClockCycles
from mdo_defs import D
from mdo_ring import CQE_BYTES, SQE_BYTES, Completion

CLOCK_NS = 2

# The capacity cases run at full size unless MDO_TOP_SCALE shrinks them
DEFAULT_SCALE = "1"

# Host memory map used by the testbench
SQ_BASE = 0x1000_0000
CQ_BASE = 0x1010_0000
IRQ_ADDR = 0x10F0_0000
IMAGE_BASE = 0x2000_0000
DATA_BASE = 0x4000_0000
SCRATCH_BASE = 0x6000_0000


def top_test(cycles=200_000, **kwargs):
    """cocotb test with a cycle watchdog: the test fails after `cycles` clocks."""
    # Stretch the watchdog for a slower host memory than the benches assume
    slowest = max(memory_latency(0, 0))
    cycles = cycles * (1 + slowest // 64)
    return cocotb.test(timeout_time=cycles * CLOCK_NS, timeout_unit="ns", **kwargs)


def scale():
    """Size knob for the large cases (MDO_TOP_SCALE, 1 = full size)."""
    return float(os.environ.get("MDO_TOP_SCALE", DEFAULT_SCALE))


def variant():
    return int(os.environ.get("MDO_VARIANT", "0"))


def memory_latency(read_latency, write_latency):
    """Host memory latencies of a bench, replaced by MDO_READ_LATENCY and MDO_WRITE_LATENCY where set."""
    read = int(os.environ.get("MDO_READ_LATENCY", read_latency))
    write = int(os.environ.get("MDO_WRITE_LATENCY", write_latency))
    return read, write


class ProtocolError(AssertionError):
    pass


class _LatencyRead(AxiSlaveRead, Memory):
    """AXI read responder with a fixed latency and out-of-order return by ID.

    A burst is returned whole once its latency has passed. Bursts of
    different IDs that are due together may be returned in any order when
    `reorder` is set. With `interleave` set, the beats of every burst that
    is due go out in turn, one beat of each ID at a time.
    """

    def __init__(self, bus, clock, reset, mem, owner):
        self.owner = owner
        self._due = []
        self._due_event = Event()
        self._sequence = 0
        self._return_cr = None
        self._open = None
        super().__init__(bus, clock, reset, reset_active_level=False, mem=mem)

    def _handle_reset(self, state):
        super()._handle_reset(state)
        if state:
            if self._return_cr is not None:
                self._return_cr.cancel()
                self._return_cr = None
            self._due.clear()
            self._open = None
        elif self._return_cr is None:
            self._return_cr = cocotb.start_soon(self._return())

    async def _process_read(self):
        while True:
            ar = await self.ar_channel.recv()
            arid = int(ar.arid)
            addr = int(ar.araddr)
            beats = int(ar.arlen) + 1
            size = int(ar.arsize)
            burst = int(ar.arburst)
            self.owner.on_read(arid, addr, beats, size, burst)
            due = int(get_sim_time("ps")) + self.owner.read_delay(addr) * CLOCK_NS * 1000
            order = self.owner.rng.random() if self.owner.reorder else self._sequence
            heapq.heappush(self._due, (due, order, self._sequence, arid, addr, beats))
            self._sequence += 1
            self._due_event.set()

    async def _return(self):
        while True:
            if not self._due:
                self._due_event.clear()
                await self._due_event.wait()
                continue
            now = int(get_sim_time("ps"))
            due = self._due[0][0]
            if due > now:
                # A read with a shorter latency can become due first
                self._due_event.clear()
                await First(Timer(due - now, "ps"), self._due_event.wait())
                continue

            # Pick among the bursts already due
            ready = [item for item in self._due if item[0] <= now]
            item = min(ready, key=lambda entry: entry[1])
            self._due.remove(item)
            heapq.heapify(self._due)
            _, _, _, arid, addr, beats = item
            if self.owner.interleave:
                await self._interleave([[arid, addr, beats, 0]])
                continue
            for beat in range(beats):
                await self._send_beat(arid, addr, beat, beats)

    async def _send_beat(self, arid, addr, beat, beats):
        beat_addr = addr + beat * 128
        r = self.r_channel._transaction_obj()
        r.rid = arid
        r.rlast = int(beat == beats - 1)
        resp = self.owner.read_response(beat_addr)
        r.rresp = resp
        data = bytes(128) if resp != AxiResp.OKAY else self.mem[beat_addr : beat_addr + 128]
        r.rdata = int.from_bytes(data, "little")
        if self._open is not None and self._open != arid:
            self.owner.interleaved_beats += 1
        self._open = None if beat == beats - 1 else arid
        await self.r_channel.send(r)

    async def _interleave(self, active):
        """Send one beat of each open burst in turn, opening bursts as they fall due."""
        while active:
            # Keep at most two beats queued, so that bursts due a cycle later still interleave
            while self.r_channel.count() >= 2:
                await RisingEdge(self.clock)
            now = int(get_sim_time("ps"))
            for item in [item for item in self._due if item[0] <= now]:
                self._due.remove(item)
                active.append([item[3], item[4], item[5], 0])
            heapq.heapify(self._due)
            burst = active.pop(0)
            arid, addr, beats, beat = burst
            await self._send_beat(arid, addr, beat, beats)
            burst[3] += 1
            if burst[3] < beats:
                active.append(burst)


class _LatencyWrite(AxiSlaveWrite, Memory):
    """AXI write responder that returns B after a fixed latency."""

    def __init__(self, bus, clock, reset, mem, owner):
        self.owner = owner
        self._b_cr = None
        self._b_queue = []
        self._b_event = Event()
        super().__init__(bus, clock, reset, reset_active_level=False, mem=mem)

    def _handle_reset(self, state):
        super()._handle_reset(state)
        if state:
            if self._b_cr is not None:
                self._b_cr.cancel()
                self._b_cr = None
            self._b_queue.clear()
        elif self._b_cr is None:
            self._b_cr = cocotb.start_soon(self._respond())

    async def _process_write(self):
        while True:
            aw = await self.aw_channel.recv()
            awid = int(aw.awid)
            addr = int(aw.awaddr)
            beats = int(aw.awlen) + 1
            self.owner.on_write(awid, addr, beats, int(aw.awsize), int(aw.awburst))
            resp = AxiResp.OKAY
            for beat in range(beats):
                w = await self.w_channel.recv()
                beat_addr = addr + beat * 128
                strb = int(w.wstrb)
                data = int(w.wdata).to_bytes(128, "little")
                if int(w.wlast) != int(beat == beats - 1):
                    self.owner.violation(f"WLAST wrong on beat {beat} of {beats} at {addr:#x}")
                beat_resp = self.owner.write_response(beat_addr)
                if beat_resp != AxiResp.OKAY:
                    resp = beat_resp
                    continue
                if strb == (1 << 128) - 1:
                    self.mem[beat_addr : beat_addr + 128] = data
                else:
                    for lane in range(128):
                        if strb >> lane & 1:
                            self.mem[beat_addr + lane] = data[lane]
                self.owner.on_write_data(beat_addr, data, strb)
            due = int(get_sim_time("ps")) + self.owner.write_latency * CLOCK_NS * 1000
            self._b_queue.append((due, awid, resp))
            self._b_event.set()

    async def _respond(self):
        while True:
            if not self._b_queue:
                self._b_event.clear()
                await self._b_event.wait()
                continue
            due, awid, resp = self._b_queue[0]
            now = int(get_sim_time("ps"))
            if due > now:
                await Timer(due - now, "ps")
                continue
            self._b_queue.pop(0)
            b = self.b_channel._transaction_obj()
            b.bid = awid
            b.bresp = resp
            await self.b_channel.send(b)


class HostMemory(Memory):
    """Host memory on m_axi with latency, error injection and access logs."""

    def __init__(self, dut, clock, reset, read_latency=64, write_latency=32, seed=1):
        super().__init__(size=2**48)
        self.read_latency = read_latency
        self.write_latency = write_latency
        self.reorder = False
        self.interleave = False
        self.interleaved_beats = 0
        self.rng = random.Random(seed)
        self.read_log = []
        self.write_log = []
        self.read_errors = []
        self.write_errors = []
        self.watchers = []
        self.violations = []
        self.slow_reads = []
        bus = AxiBus.from_prefix(dut, "m_axi")
        self.write_if = _LatencyWrite(bus.write, clock, reset, self.mem, self)
        self.read_if = _LatencyRead(bus.read, clock, reset, self.mem, self)

    # Error injection: [low, high) answers with resp

    def inject_read_error(self, low, high, resp=AxiResp.SLVERR):
        self.read_errors.append((low, high, resp))

    def inject_write_error(self, low, high, resp=AxiResp.SLVERR):
        self.write_errors.append((low, high, resp))

    def set_read_latency(self, low, high, latency):
        """Reads that start in [low, high) take `latency` cycles; the last range given wins."""
        self.slow_reads.insert(0, (low, high, latency))

    def read_delay(self, addr):
        for low, high, latency in self.slow_reads:
            if low <= addr < high:
                return latency
        return self.read_latency

    def clear_errors(self):
        self.read_errors.clear()
        self.write_errors.clear()

    def read_response(self, addr):
        for low, high, resp in self.read_errors:
            if low <= addr < high:
                return resp
        return AxiResp.OKAY

    def write_response(self, addr):
        for low, high, resp in self.write_errors:
            if low <= addr < high:
                return resp
        return AxiResp.OKAY

    # Access checks and logs

    def violation(self, text):
        self.violations.append(text)

    def _check_burst(self, kind, addr, beats, size, burst):
        if size != D.AXI_SIZE_BEAT or burst != D.AXI_BURST_INCR:
            self.violation(f"{kind} {addr:#x} size {size} burst {burst}")
        if addr % 128:
            self.violation(f"{kind} {addr:#x} not beat aligned")
        if beats * 128 > 2048 or addr // 2048 != (addr + beats * 128 - 1) // 2048:
            self.violation(f"{kind} {addr:#x} of {beats} beats crosses a 2 KB boundary")

    def on_read(self, arid, addr, beats, size, burst):
        self._check_burst("read", addr, beats, size, burst)
        self.read_log.append((int(get_sim_time("ns")) // CLOCK_NS, arid, addr, beats))

    def on_write(self, awid, addr, beats, size, burst):
        self.write_log.append((int(get_sim_time("ns")) // CLOCK_NS, awid, addr, beats))
        if addr != IRQ_ADDR:
            self._check_burst("write", addr, beats, size, burst)

    def on_write_data(self, addr, data, strb):
        for low, high, callback in self.watchers:
            if low < addr + 128 and addr < high:
                callback(addr, data, strb)

    def watch(self, low, high, callback):
        self.watchers.append((low, high, callback))

    def reads_in(self, low, high, since=0):
        return [entry for entry in self.read_log[since:] if entry[2] < high and entry[2] + entry[3] * 128 > low]


class TopEnv:
    """mdo_coe_top with host memory, register master, idle transport streams
    and the reference model."""

    def __init__(self, dut, read_latency=64, write_latency=32):
        from model import CoeModel

        self.dut = dut
        self.log = dut._log
        self.variant = variant()
        self.clock = dut.clk
        self.model = CoeModel(self.variant)
        self.errors = []
        dut.rst_n.setimmediatevalue(0)
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())

        for name in ("s_axil", "m_axi", "m_axis_wr", "m_axis_ctl", "s_axis_cpl", "s_axis_ctl", "s_axis_rxd"):
            logging.getLogger(f"cocotb.{dut._name}.{name}").setLevel(logging.WARNING)
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst_n, reset_active_level=False)
        read_latency, write_latency = memory_latency(read_latency, write_latency)
        self.log.info("host memory latency: %d cycles for reads, %d for writes", read_latency, write_latency)
        self.mem = HostMemory(dut, dut.clk, dut.rst_n, read_latency, write_latency)

        # Transport streams stay idle; sinks record anything the engine sends
        self.wr_sink = AxiStreamSink(AxiStreamBus.from_prefix(dut, "m_axis_wr"), dut.clk, dut.rst_n, reset_active_level=False)
        self.ctl_sink = AxiStreamSink(AxiStreamBus.from_prefix(dut, "m_axis_ctl"), dut.clk, dut.rst_n, reset_active_level=False)
        self.cpl_source = AxiStreamSource(AxiStreamBus.from_prefix(dut, "s_axis_cpl"), dut.clk, dut.rst_n, reset_active_level=False)
        self.ctl_source = AxiStreamSource(AxiStreamBus.from_prefix(dut, "s_axis_ctl"), dut.clk, dut.rst_n, reset_active_level=False)
        self.rxd_source = AxiStreamSource(AxiStreamBus.from_prefix(dut, "s_axis_rxd"), dut.clk, dut.rst_n, reset_active_level=False)
        for name in ("s_axis_cpl", "s_axis_ctl", "s_axis_rxd"):
            getattr(dut, f"{name}_tvalid").setimmediatevalue(0)

        self.mem.watch(CQ_BASE, CQ_BASE + (CQE_BYTES << 16), self._cq_written)
        self.cq_event = Event()
        self.image_next = IMAGE_BASE
        self.cookie = 0x100
        self.sq_log2 = 0
        self.cq_log2 = 0

    @property
    def cycle(self):
        return int(get_sim_time("ns")) // CLOCK_NS

    # Reset

    async def reset(self, cycles=8, wait_ready=True):
        """Assert rst_n for `cycles` and release it; the model resets too."""
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, cycles)
        await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.model.reset()

        # Leave the synchronizer its two edges; first_cycle_read covers the access right at release
        await ClockCycles(self.dut.clk, 4)
        self.sq_tail = 0
        self.sq_head = 0
        self.cq_head = 0
        self.cq_phase = 1
        self.image_next = IMAGE_BASE
        if wait_ready:
            await self.wait_ready()

    async def wait_ready(self, limit=D.INIT_CYCLES + 64):
        start = self.cycle
        while True:
            status = await self.read_reg(D.REG_STATUS)
            if status >> D.STATUS_READY_BIT & 1:
                self.log.info("STATUS.READY after %d cycles", self.cycle - start)
                return self.cycle - start
            if self.cycle - start > limit:
                raise AssertionError(f"STATUS.READY not set {limit} cycles after reset (STATUS {status:#x})")
            await ClockCycles(self.dut.clk, 32)

    # Registers

    async def read_reg(self, addr, limit=2000):
        try:
            response = await with_timeout(self.axil.read(addr, 4), limit * CLOCK_NS, "ns")
        except SimTimeoutError:
            raise AssertionError(f"s_axil read of {addr:#05x} got no response in {limit} cycles") from None
        return int.from_bytes(response.data, "little")

    async def write_reg(self, addr, value, limit=2000):
        self.model.write_reg(addr, value)
        try:
            await with_timeout(self.axil.write(addr, (value & 0xFFFFFFFF).to_bytes(4, "little")), limit * CLOCK_NS, "ns")
        except SimTimeoutError:
            raise AssertionError(f"s_axil write of {addr:#05x} got no response in {limit} cycles") from None

    async def read_counter(self, index):
        await self.write_reg(D.REG_COUNTER_SELECT, index)
        low = await self.read_reg(D.REG_COUNTER_LO)
        high = await self.read_reg(D.REG_COUNTER_HI)
        return high << 32 | low

    async def set_comm(self, index, size, rank, base, valid=True):
        await self.write_reg(D.REG_COMM_INDEX, index)
        await self.write_reg(D.REG_COMM_SIZE_RANK, size | rank << 16)
        await self.write_reg(D.REG_COMM_BASE, base | int(valid) << D.COMM_BASE_VALID_BIT)
        await self.write_reg(D.REG_COMM_CMD, D.TABLE_CMD_WRITE)
        await self._table_idle(D.REG_COMM_CMD)

    async def set_peer(self, index, peer):
        await self.write_reg(D.REG_RANKMAP_INDEX, index)
        await self.write_reg(D.REG_RANKMAP_PEER, peer)
        await self.write_reg(D.REG_RANKMAP_CMD, D.TABLE_CMD_WRITE)
        await self._table_idle(D.REG_RANKMAP_CMD)

    async def _table_idle(self, addr, limit=256):
        for _ in range(limit):
            if not (await self.read_reg(addr)) >> D.TABLE_CMD_BUSY_BIT & 1:
                return
        raise AssertionError(f"table command at {addr:#x} still busy")

    # Host memory

    def write_host(self, addr, data):
        """Write host memory and the model's copy of it."""
        self.mem.write(addr, data)
        self.model.memory.write(addr, data)

    def place_image(self, image, addr=None):
        """Write an image into host memory; return (address, LOAD length)."""
        data = image.encode() if hasattr(image, "encode") else bytes(image)
        length = image.length() if hasattr(image, "length") else len(data)
        if addr is None:
            addr = self.image_next
            self.image_next = (addr + len(data) + 0xFFF) // 0x1000 * 0x1000
        self.write_host(addr, data)
        return addr, length

    def inject_read_error(self, low, high, resp=AxiResp.SLVERR):
        self.mem.inject_read_error(low, high, resp)
        self.model.read_faults.append((low, high))

    def inject_write_error(self, low, high, resp=AxiResp.SLVERR):
        self.mem.inject_write_error(low, high, resp)
        self.model.write_faults.append((low, high))

    def clear_errors(self):
        self.mem.clear_errors()
        self.model.read_faults.clear()
        self.model.write_faults.clear()

    # Rings

    async def setup_rings(self, sq_log2=6, cq_log2=6, scratch_slice=0x10000):
        self.sq_log2 = sq_log2
        self.cq_log2 = cq_log2
        self.mem.write(SQ_BASE, bytes(SQE_BYTES << sq_log2))
        self.mem.write(CQ_BASE, bytes(CQE_BYTES << cq_log2))
        for addr, value in (
            (D.REG_SQ_BASE_LO, SQ_BASE & 0xFFFFFFFF),
            (D.REG_SQ_BASE_HI, SQ_BASE >> 32),
            (D.REG_SQ_SIZE, sq_log2),
            (D.REG_CQ_BASE_LO, CQ_BASE & 0xFFFFFFFF),
            (D.REG_CQ_BASE_HI, CQ_BASE >> 32),
            (D.REG_CQ_SIZE, cq_log2),
            (D.REG_CQ_HEAD, 0),
            (D.REG_SCRATCH_BASE_LO, SCRATCH_BASE & 0xFFFFFFFF),
            (D.REG_SCRATCH_BASE_HI, SCRATCH_BASE >> 32),
            (D.REG_SCRATCH_SLICE, scratch_slice),
            (D.REG_CONTROL, 1 << D.CONTROL_ENABLE_BIT),
        ):
            await self.write_reg(addr, value)
        self.sq_tail = 0
        self.sq_head = 0
        self.cq_head = 0
        self.cq_phase = 1

    def next_cookie(self):
        self.cookie += 1
        return self.cookie

    async def _sq_space(self):
        size = 1 << self.sq_log2
        while (self.sq_tail + 1) % size == self.sq_head % size:
            self.sq_head = await self.read_reg(D.REG_SQ_HEAD)
            if (self.sq_tail + 1) % size == self.sq_head % size:
                await ClockCycles(self.dut.clk, 16)

    async def post(self, command):
        """Write one entry into the submission ring (no doorbell); return its Expect."""
        await self._sq_space()
        expect = self.model.command(command)
        slot = self.sq_tail % (1 << self.sq_log2)
        self.mem.write(SQ_BASE + slot * SQE_BYTES, command.encode())
        self.sq_tail = (self.sq_tail + 1) % (1 << self.sq_log2)
        return expect

    async def doorbell(self):
        await self.write_reg(D.REG_SQ_TAIL, self.sq_tail)

    async def submit(self, *commands):
        expects = []
        for command in commands:
            expects.append(await self.post(command))
            if (self.sq_tail + 2) % (1 << self.sq_log2) == self.sq_head % (1 << self.sq_log2):
                await self.doorbell()
        await self.doorbell()
        return expects

    def _cq_written(self, addr, data, strb):
        self.cq_event.set()

    async def next_completion(self, limit=50_000):
        """Wait for the entry at the CQ head with the expected phase and take it."""
        size = 1 << self.cq_log2
        start = self.cycle
        report = start + 20_000
        while True:
            slot = self.cq_head
            raw = self.mem.read(CQ_BASE + slot * CQE_BYTES, CQE_BYTES)
            cqe = Completion.decode(raw, slot)
            if cqe.phase == self.cq_phase:
                self.cq_head = (self.cq_head + 1) % size
                if self.cq_head == 0:
                    self.cq_phase ^= 1
                return cqe
            if self.cycle - start > limit:
                raise AssertionError(f"no completion in CQ slot {slot} within {limit} cycles; {await self.summary()}")
            if self.cycle >= report:
                report += 20_000
                self.log.info("waiting for CQ slot %d: %d reads, %d writes so far", slot, len(self.mem.read_log), len(self.mem.write_log))
            self.cq_event.clear()
            await First(self.cq_event.wait(), ClockCycles(self.dut.clk, 256))

    async def collect(self, count, limit=50_000, release=True):
        """Take `count` completions, check each against the model and return them."""
        seen = []
        for _ in range(count):
            cqe = await self.next_completion(limit)
            self.check(cqe)
            seen.append(cqe)
            if release:
                await self.write_reg(D.REG_CQ_HEAD, self.cq_head)
        return seen

    def check(self, cqe):
        expect = self.model.pending.get(cqe.cookie)
        if expect is None:
            raise AssertionError(f"unexpected completion {cqe}")
        problems = expect.mismatches(cqe)
        if problems:
            raise AssertionError(f"{cqe}: {', '.join(problems)} ({expect})")
        self.model.retire(cqe.cookie)
        self.log.info("%s", cqe)

    async def command(self, *commands, limit=50_000):
        """Submit commands and wait for every completion that is not pending."""
        expects = await self.submit(*commands)
        immediate = [expect for expect in expects if not expect.pending]
        seen = await self.collect(len(immediate), limit)
        return expects, seen

    async def load(self, image, limit=50_000, expect_ok=True, **kwargs):
        addr, length = self.place_image(image)
        from mdo_ring import load

        (expect,), (cqe,) = await self.command(load(addr, length, self.next_cookie(), **kwargs), limit=limit)
        if expect_ok:
            assert cqe.status == D.ST_OK, f"load failed: {cqe}"
        return cqe.handle if cqe.status == D.ST_OK else None

    async def run(self, handle, limit=50_000):
        from mdo_ring import run

        (expect,) = await self.submit(run(handle, self.next_cookie()))
        (cqe,) = await self.collect(1, limit)
        return cqe

    async def raw_command(self, command, limit=100_000):
        """Run one command outside the model and return its completion unchecked."""
        await self._sq_space()
        slot = self.sq_tail % (1 << self.sq_log2)
        self.mem.write(SQ_BASE + slot * SQE_BYTES, command.encode())
        self.sq_tail = (self.sq_tail + 1) % (1 << self.sq_log2)
        await self.doorbell()
        cqe = await self.next_completion(limit)
        await self.write_reg(D.REG_CQ_HEAD, self.cq_head)
        self.model.counters[D.CNT_COMMANDS] += 1
        self.model.counters[D.CNT_COMPLETIONS] += 1
        return cqe

    async def resync_load(self, expect, cqe):
        """After a LOAD that disagreed with the model, free the handle on both sides."""
        from mdo_ring import unload

        if cqe.status == D.ST_OK:
            await self.raw_command(unload(cqe.handle, self.next_cookie()))
        if expect.status == D.ST_OK:
            cookie = self.next_cookie()
            self.model.command(unload(expect.handle, cookie))
            self.model.pending.pop(cookie)
            self.model.counters[D.CNT_COMMANDS] -= 1

    async def summary(self):
        """Ring and memory state for a failure message."""
        head = await self.read_reg(D.REG_SQ_HEAD)
        tail = await self.read_reg(D.REG_CQ_TAIL)
        status = await self.read_reg(D.REG_STATUS)
        return (
            f"cycle {self.cycle}, SQ_HEAD {head} of tail {self.sq_tail}, CQ_TAIL {tail}, STATUS {status:#x}, "
            f"{len(self.mem.read_log)} reads, {len(self.mem.write_log)} writes, last read {self.mem.read_log[-1:]}"
        )

    # End-of-test checks

    def soft(self, condition, text):
        """Record a failed check and carry on; finish() fails the test."""
        if not condition:
            self.log.error("%s", text)
            self.errors.append(text)

    def finish(self, transport_idle=True):
        assert not self.errors, f"{len(self.errors)} checks failed: " + "; ".join(self.errors[:6])
        assert not self.mem.violations, "m_axi rule broken: " + "; ".join(self.mem.violations[:8])
        if transport_idle:
            assert self.wr_sink.empty(), "work request issued by a schedule of NOPs and COPYs"
            assert self.ctl_sink.empty(), "control message sent by a schedule of NOPs and COPYs"


async def start(dut, read_latency=64, write_latency=32, rings=True, **ring_args):
    """Build the environment, reset, wait for READY and set up the rings."""
    env = TopEnv(dut, read_latency, write_latency)
    await env.reset()
    if rings:
        await env.setup_rings(**ring_args)
    return env


async def first_cycle_read(env, addr, limit=200):
    """Release reset and hold a register read on s_axil from the first cycle after.

    Returns the value read, or None if the read got no response; the
    register master is then cleared by another reset.
    """
    await RisingEdge(env.dut.clk)
    env.dut.rst_n.value = 1
    try:
        return await env.read_reg(addr, limit)
    except AssertionError:
        env.dut.rst_n.value = 0
        await ClockCycles(env.dut.clk, 4)
        env.dut.rst_n.value = 1
        await ClockCycles(env.dut.clk, 4)
        return None
