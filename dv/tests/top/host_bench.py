"""Host queue tests at the top level: interrupts, abort, counters, fatal errors and reset."""

import random

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge
from cocotbext.axi import AxiResp, AxiStreamFrame

from mdo_clock import ClockCycles, sample_edges
from mdo_compile import copy_chain, nop_chain
from mdo_defs import D, error_name, status_name
from mdo_env import CLOCK_NS, CQ_BASE, DATA_BASE, IMAGE_BASE, IRQ_ADDR, SQ_BASE, start, top_test, variant
from mdo_image import Buffer, ScheduleImage, Vertex
from mdo_ring import CQE_BYTES, SQE_BYTES, Completion, abort, load, run, unload
from model.interrupts import InterruptCoalescing, match_timeline
from model.protocol import FIN, RCV_RDY, SND_RDY, Message, WorkRequest
from model.protocol import Completion as TransportCompletion

# Interrupt message address, not beat aligned so that the strobes show the offset
IRQ_TARGET = IRQ_ADDR + 0x44
IRQ_VALUE = 0x1EC0_0A5E

# Cycles from the due point of an interrupt to its write address, or from the
# write response of the message before it. The specification gives no bound,
# so this is the bench's own, to catch a message that is lost or held.
IRQ_LATENCY = 64

# Schedule data placed in a slow region of host memory
SLOW_BASE = DATA_BASE + 0x0800_0000
SLOW_BYTES = 0x0100_0000

# Slack for an event seen at a port to reach a counter
COUNTER_SLACK = 16

# Reads that m_axi may hold outstanding
READ_WINDOW = 64

ENGINE_PEER = 10
REMOTE_PEER = 11
INCARNATION = 3


def rng(name):
    return random.Random(name)


def fill(rand, length):
    return bytes(rand.getrandbits(8) for _ in range(length))


def cycle_graph():
    """Root -> 0 -> 1 -> 2 -> 1, which never finishes."""
    image = ScheduleImage(vertices=[Vertex(), Vertex(), Vertex()], root=[0])
    image.vertices[0].succ = [1]
    image.vertices[1].succ = [2]
    image.vertices[2].succ = [1]
    return image


def parallel_copies(source, dest, count, length):
    """`count` independent copies of `length` bytes, all in the root span."""
    image = ScheduleImage(buffers=[source, dest])
    for index in range(count):
        image.add(Vertex(opcode=D.OPC_COPY, buf_a=0, off_a=index * length, buf_b=1, off_b=index * length, length=length))
    image.root = list(range(count))
    return image


def _int(signal):
    value = signal.value
    return int(value) if value.is_resolvable else 0


class PortLog:
    """Handshakes on m_axi and the subordinate streams, cycle by cycle."""

    STREAMS = ("s_axis_cpl", "s_axis_ctl", "s_axis_rxd", "m_axis_wr", "m_axis_ctl")
    VALIDS = (
        "m_axi_awvalid",
        "m_axi_bvalid",
        "m_axi_arvalid",
        "m_axi_rvalid",
        "s_axis_cpl_tvalid",
        "s_axis_ctl_tvalid",
        "s_axis_rxd_tvalid",
        "m_axis_wr_tvalid",
        "m_axis_ctl_tvalid",
    )
    OUTPUTS = (
        "s_axis_cpl_tready",
        "s_axis_ctl_tready",
        "s_axis_rxd_tready",
        "m_axis_wr_tvalid",
        "m_axis_ctl_tvalid",
        "m_axi_awvalid",
        "m_axi_wvalid",
        "m_axi_arvalid",
        "m_axi_bready",
        "m_axi_rready",
        "s_axil_awready",
        "s_axil_wready",
        "s_axil_arready",
        "s_axil_bvalid",
        "s_axil_rvalid",
    )

    def __init__(self, env, irq_target=IRQ_TARGET):
        self.env = env
        self.dut = env.dut
        self.irq_line = irq_target // D.BEAT_BYTES * D.BEAT_BYTES
        self.writes = []
        self.responses = []
        self.reads = []
        self.read_ends = []
        self.read_errors = []
        self.open_writes = {}
        self.open_reads = {}
        self.peak_reads = 0
        self.handshakes = {name: [] for name in self.STREAMS}
        self.in_reset = []
        self.cq_entries = {}
        self.cq_written = []
        readies = ["m_axi_awready", "m_axi_bready", "m_axi_arready", "m_axi_rready"] + [f"{name}_tready" for name in self.STREAMS]
        self.port = {name: getattr(self.dut, name) for name in ("rst_n",) + self.VALIDS + self.OUTPUTS + tuple(readies)}
        env.mem.watch(CQ_BASE, CQ_BASE + (CQE_BYTES << 16), self._cq_data)
        cocotb.start_soon(self._run())

    def _cq_data(self, addr, data, strb):
        # Write responses come back in write order here, so each beat address keeps a queue
        entries = []
        for slot in range(D.BEAT_BYTES // CQE_BYTES):
            lanes = (1 << CQE_BYTES) - 1 << slot * CQE_BYTES
            if strb & lanes:
                entries.append(Completion.decode(data[slot * CQE_BYTES : (slot + 1) * CQE_BYTES]))
        self.cq_entries.setdefault(addr, []).append(entries)

    async def _run(self):
        dut = self.dut
        wake = [FallingEdge(dut.rst_n)] + [RisingEdge(self.port[name]) for name in self.VALIDS]
        await sample_edges(dut.clk, CLOCK_NS * 1000, lambda: self._sample(self.env.cycle), wake)

    def _sample(self, cycle):
        """Record this cycle's handshakes; True while a valid is high or rst_n is low."""
        dut = self.dut
        port = self.port
        if not _int(port["rst_n"]):
            self.open_writes.clear()
            self.open_reads.clear()
            for name in self.OUTPUTS:
                if _int(port[name]):
                    self.in_reset.append((cycle, name))
            return True
        valid = {name: _int(port[name]) for name in self.VALIDS}

        # Record write bursts and their responses
        if valid["m_axi_awvalid"] and _int(port["m_axi_awready"]):
            ident = _int(dut.m_axi_awid)
            addr = _int(dut.m_axi_awaddr)
            beats = _int(dut.m_axi_awlen) + 1
            self.writes.append((cycle, ident, addr, beats))
            self.open_writes.setdefault(ident, []).append(addr)
        if valid["m_axi_bvalid"] and _int(port["m_axi_bready"]):
            ident = _int(dut.m_axi_bid)
            pending = self.open_writes.get(ident)
            addr = pending.pop(0) if pending else None
            resp = _int(dut.m_axi_bresp)
            self.responses.append((cycle, addr, resp))
            queue = self.cq_entries.get(addr)
            if queue:
                for entry in queue.pop(0):
                    self.cq_written.append((cycle, entry, resp))

        # Record reads and count those outstanding
        if valid["m_axi_arvalid"] and _int(port["m_axi_arready"]):
            ident = _int(dut.m_axi_arid)
            addr = _int(dut.m_axi_araddr)
            self.reads.append((cycle, ident, addr, _int(dut.m_axi_arlen) + 1))
            self.open_reads[ident] = addr
            self.peak_reads = max(self.peak_reads, len(self.open_reads))
        if valid["m_axi_rvalid"] and _int(port["m_axi_rready"]):
            ident = _int(dut.m_axi_rid)
            if _int(dut.m_axi_rresp):
                self.read_errors.append((cycle, self.open_reads.get(ident)))
            if _int(dut.m_axi_rlast):
                self.read_ends.append((cycle, self.open_reads.pop(ident, None)))

        for name in self.STREAMS:
            if valid[f"{name}_tvalid"] and _int(port[f"{name}_tready"]):
                self.handshakes[name].append(cycle)
        return any(valid.values())

    # Filter the records

    def outstanding_reads(self):
        return len(self.open_reads)

    def irq_writes(self, since=0):
        return [cycle for cycle, _, addr, _ in self.writes if addr == self.irq_line and cycle >= since]

    def irq_responses(self, since=0):
        return [cycle for cycle, addr, _ in self.responses if addr == self.irq_line and cycle >= since]

    def cq_responses(self, since=0, until=None):
        return [cycle for cycle, _, resp in self.cq_written if cycle >= since and (until is None or cycle <= until) and resp == 0]

    async def cq_response(self, since, limit=2000):
        """Cycle of the first completion write response at or after `since`."""
        for _ in range(limit):
            found = self.cq_responses(since)
            if found:
                return found[0]
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"no completion write response within {limit} cycles of cycle {since}")

    async def cq_response_of(self, cookie, limit=2000):
        """Cycles of the write responses of the completion with `cookie`, once there is one."""
        for _ in range(limit):
            found = [cycle for cycle, entry, _ in self.cq_written if entry.cookie == cookie]
            if found:
                return found
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"no write response for the completion of cookie {cookie:#x} within {limit} cycles")

    def cq_writes(self, since=0):
        return [entry for entry in self.writes if CQ_BASE <= entry[2] < CQ_BASE + (CQE_BYTES << 16) and entry[0] >= since]

    def sq_reads(self, since=0):
        return [entry for entry in self.reads if SQ_BASE <= entry[2] < SQ_BASE + (SQE_BYTES << 16) and entry[0] >= since]


# Interrupt helpers


async def set_irq(env, enable, count, timer, target=IRQ_TARGET, value=IRQ_VALUE):
    await env.write_reg(D.REG_IRQ_ADDR_LO, target & 0xFFFFFFFF)
    await env.write_reg(D.REG_IRQ_ADDR_HI, target >> 32)
    await env.write_reg(D.REG_IRQ_DATA, value)
    await env.write_reg(D.REG_IRQ_TIMER, timer)
    await env.write_reg(D.REG_IRQ_CTRL, int(enable) << D.IRQ_CTRL_ENABLE_BIT | count << D.IRQ_CTRL_COUNT_LSB)


class IrqContent:
    """Checks the bytes and strobes of every interrupt message."""

    def __init__(self, env, target=IRQ_TARGET, value=IRQ_VALUE):
        self.env = env
        self.target = target
        self.value = value
        self.count = 0
        line = target // D.BEAT_BYTES * D.BEAT_BYTES
        env.mem.watch(line, line + D.BEAT_BYTES, self._written)

    def _written(self, addr, data, strb):
        self.count += 1
        offset = self.target % D.BEAT_BYTES
        self.env.soft(strb == 0xF << offset, f"interrupt strobes {strb:#x}, expected {0xF << offset:#x}")
        seen = int.from_bytes(data[offset : offset + 4], "little")
        self.env.soft(seen == self.value, f"interrupt data {seen:#x}, expected {self.value:#x}")


def bad_handle(env, index=50):
    """A command that completes at once with BAD_HANDLE."""
    return abort(index, env.next_cookie())


def check_irq_timeline(env, log, name, threshold, timer, since, until, slack=1):
    """Compare the interrupt writes in [since, until] with the coalescing model."""
    responses = log.cq_responses(since, until)
    seen = [cycle for cycle in log.irq_writes(since) if cycle <= until]
    answered = [cycle for cycle in log.irq_responses(seen[0]) if cycle <= until] if seen else []
    model = InterruptCoalescing(threshold, timer, slack=slack)
    timelines = model.timelines(responses, until=until)
    match = match_timeline(timelines, seen, IRQ_LATENCY, until=until, answered=answered)
    env.log.info("%s: %d completion responses at %s, %d interrupt writes at %s, due at %s", name, len(responses), responses, len(seen), seen, match)
    if match is None:
        env.soft(False, f"{name}: interrupt writes at {seen} follow no allowed timeline (responses {responses}, allowed {timelines[:4]})")
    return seen


async def read_counters(env, indices):
    return {index: await env.read_counter(index) for index in indices}


async def expect_counters(env, want, what):
    for index, value in want.items():
        seen = await env.read_counter(index)
        env.soft(seen == value, f"{what}: counter {index} is {seen}, expected {value}")


def polls(env, count=200):
    """Polls of 8 cycles for an answer, with room for a round trip through a slow host memory."""
    return count + (env.mem.read_latency + env.mem.write_latency) // 2


async def wait_irq_answered(env, log, limit=5000):
    """Wait until every interrupt write has its response, so counter 7 holds whichever of the two it counts."""
    for _ in range(limit // 16):
        if len(log.irq_responses()) >= len(log.irq_writes()):
            return
        await ClockCycles(env.dut.clk, 16)
    raise AssertionError(f"{len(log.irq_writes()) - len(log.irq_responses())} interrupt writes unanswered after {limit} cycles")


async def wait_cq_settled(env, limit=5000):
    for _ in range(limit // 16):
        if await env.read_reg(D.REG_CQ_TAIL) == env.cq_head:
            return
        await ClockCycles(env.dut.clk, 16)
    raise AssertionError(f"CQ_TAIL never reached {env.cq_head}")


async def expect_bytes(env, addr, length, what):
    want = env.model.memory.read(addr, length)
    seen = env.mem.read(addr, length)
    if seen != want:
        first = next(i for i in range(length) if seen[i] != want[i])
        env.soft(False, f"{what}: byte {first} at {addr + first:#x} is {seen[first]:#04x}, model {want[first]:#04x}")
        return False
    return True


# Interrupts


@top_test(cycles=60_000)
async def irq_by_count(dut):
    """Count threshold, COUNT 0 as 1, and no counting while ENABLE is clear."""
    env = await start(dut, read_latency=16, write_latency=8)
    log = PortLog(env)
    content = IrqContent(env)
    rand = rng("irq_by_count")

    # Complete commands with interrupts disabled
    await set_irq(env, False, 3, 0)
    await env.command(*[bad_handle(env) for _ in range(5)])
    await wait_cq_settled(env)
    await ClockCycles(dut.clk, 300)
    env.soft(not log.irq_writes(), f"interrupt written with ENABLE clear at {log.irq_writes()}")

    # Coalesce 12 completions by a count of 4
    await set_irq(env, True, 4, 0)
    since = env.cycle
    for burst in (3, 1, 4, 2, 2):
        await env.command(*[bad_handle(env) for _ in range(burst)])
        await ClockCycles(dut.clk, rand.randint(1, 200))
    await wait_cq_settled(env)
    await ClockCycles(dut.clk, 300)
    seen = check_irq_timeline(env, log, "threshold 4", 4, 0, since, env.cycle)
    env.soft(len(seen) == 3, f"threshold 4: {len(seen)} interrupts for 12 completions, expected 3")

    # Treat COUNT 0 as 1
    await set_irq(env, True, 0, 0)
    since = env.cycle
    for _ in range(3):
        await env.command(bad_handle(env))
        await ClockCycles(dut.clk, 50)
    await wait_cq_settled(env)
    await ClockCycles(dut.clk, 200)
    seen = check_irq_timeline(env, log, "threshold 0", 1, 0, since, env.cycle)
    env.soft(len(seen) == 3, f"threshold 0: {len(seen)} interrupts for 3 completions, expected 3")

    # Keep the count at 0 while ENABLE is clear
    await set_irq(env, False, 4, 0)
    await env.command(*[bad_handle(env) for _ in range(3)])
    await wait_cq_settled(env)
    await ClockCycles(dut.clk, 100)
    await set_irq(env, True, 4, 0)
    since = env.cycle
    await env.command(*[bad_handle(env) for _ in range(2)])
    await wait_cq_settled(env)
    await ClockCycles(dut.clk, 300)
    env.soft(not log.irq_writes(since), f"interrupt after 2 completions: completions counted while ENABLE was clear ({log.irq_writes(since)})")
    await env.command(*[bad_handle(env) for _ in range(2)])
    await wait_cq_settled(env)
    await ClockCycles(dut.clk, 300)
    seen = check_irq_timeline(env, log, "after enable", 4, 0, since, env.cycle)
    env.soft(len(seen) == 1, f"after enable: {len(seen)} interrupts for 4 completions, expected 1")

    # Check the shape of every message
    for cycle, _, addr, beats in log.writes:
        if addr == log.irq_line:
            env.soft(beats == 1, f"interrupt write of {beats} beats at cycle {cycle}")
    total = len(log.irq_writes())
    env.soft(content.count == total, f"{content.count} interrupt data beats for {total} interrupt writes")
    await wait_irq_answered(env, log)
    await expect_counters(env, {D.CNT_INTERRUPTS: total}, "end")
    dut._log.info("irq_by_count: %d interrupts in all", total)
    env.finish()


@top_test(cycles=80_000)
async def irq_by_timer(dut):
    """Timer coalescing, the count and timer together, and no timer when IRQ_TIMER is 0."""
    env = await start(dut, read_latency=16, write_latency=8)
    log = PortLog(env)
    IrqContent(env)
    rand = rng("irq_by_timer")

    # Stretch the timer by the extra fetch time, so the gaps fall on the same side of it at any read latency
    timer = 300 + max(0, env.mem.read_latency - 16)

    # Coalesce by the timer alone, with gaps on both sides of it
    await set_irq(env, True, 255, timer)
    since = env.cycle
    for gap in (20, 150, 400, 10, 280, 900, 60, 320):
        await env.command(*[bad_handle(env) for _ in range(rand.randint(1, 3))])
        await ClockCycles(dut.clk, gap)
    await wait_cq_settled(env)
    await ClockCycles(dut.clk, timer + 200)
    seen = check_irq_timeline(env, log, f"timer {timer}", 255, timer, since, env.cycle)
    env.soft(seen, f"timer {timer}: no interrupt written")

    # Combine a count of 3 with the timer
    await set_irq(env, True, 3, timer)
    since = env.cycle
    for gap in (30, 500, 5, 250, 700, 100):
        await env.command(*[bad_handle(env) for _ in range(rand.randint(1, 4))])
        await ClockCycles(dut.clk, gap)
    await wait_cq_settled(env)
    await ClockCycles(dut.clk, timer + 200)
    check_irq_timeline(env, log, f"count 3 and timer {timer}", 3, timer, since, env.cycle)

    # Run with no timer
    await set_irq(env, True, 255, 0)
    since = env.cycle
    await env.command(*[bad_handle(env) for _ in range(4)])
    await wait_cq_settled(env)
    await ClockCycles(dut.clk, 3000)
    env.soft(not log.irq_writes(since), f"interrupt written with no timer and 4 of 255 completions at {log.irq_writes(since)}")
    await wait_irq_answered(env, log)
    await expect_counters(env, {D.CNT_INTERRUPTS: len(log.irq_writes())}, "end")
    env.finish()


@top_test(cycles=150_000)
async def irq_timer_edge(dut):
    """A completion response on or next to the timer's last cycle: nothing lost or written twice."""
    env = await start(dut, read_latency=16, write_latency=8)
    log = PortLog(env)
    IrqContent(env)
    timer = 200
    await set_irq(env, True, 255, timer)
    since = env.cycle

    # Measure a doorbell to its completion's write response
    await env.post(bad_handle(env))
    rung = env.cycle
    await env.doorbell()
    await env.collect(1)
    delay = await log.cq_response(rung) - rung
    await ClockCycles(dut.clk, timer + 200)
    dut._log.info("doorbell to completion response: %d cycles", delay)

    # Land a second response from 6 cycles before to 6 after the expiry
    offsets = []
    for shift in range(-6, 7):
        await env.post(bad_handle(env))
        mark = env.cycle
        await env.doorbell()
        if delay + 50 > timer:
            # Ring the second doorbell before the first completion is back, which a slow host memory needs
            await ClockCycles(dut.clk, max(1, timer + shift - (env.cycle - mark)))
            await env.post(bad_handle(env))
            await env.doorbell()
            await env.collect(2)
            first = await log.cq_response(mark)
        else:
            await env.collect(1)
            first = await log.cq_response(mark)
            await env.post(bad_handle(env))
            target = first + timer + shift - delay
            if env.cycle < target:
                await ClockCycles(dut.clk, target - env.cycle)
            await env.doorbell()
            await env.collect(1)
        second = await log.cq_response(first + 1)
        offsets.append(second - first - timer)
        await ClockCycles(dut.clk, timer + 200)
    dut._log.info("second response at timer %s cycles", offsets)
    assert any(abs(offset) <= 1 for offset in offsets), f"no second response landed on the timer's last cycle: offsets {offsets}"

    until = env.cycle
    seen = check_irq_timeline(env, log, "timer edge", 255, timer, since, until)
    last_response = log.cq_responses(since)[-1]
    env.soft(seen and seen[-1] > last_response, f"last completion response at {last_response} left unreported (interrupts {seen[-3:]})")
    await wait_irq_answered(env, log)
    await expect_counters(env, {D.CNT_INTERRUPTS: len(log.irq_writes())}, "end")
    env.finish()


async def _fatal_setup(env, log, rand, slow_latency=3000):
    """IRQ on at count 255 with no timer, and a run of copies still going when the fault comes."""
    env.mem.set_read_latency(SLOW_BASE, SLOW_BASE + SLOW_BYTES, slow_latency)
    await set_irq(env, True, 255, 0)
    source = Buffer(SLOW_BASE, 16 * 1024)
    dest = Buffer(DATA_BASE + 0x20_0000, 16 * 1024)
    env.write_host(source.addr, fill(rand, source.size))
    env.write_host(dest.addr, bytes(dest.size))
    handle = await env.load(copy_chain([(source, 0, dest, 0, 8192), (source, 8192, dest, 8192, 8192)]))
    await env.submit(run(handle, env.next_cookie()))
    return dest


async def _after_fatal(env, log, name, cause, dest, fault_cycle, forced, irq_since=None, run_end=False):
    """Status registers, the forced interrupt, no fetch, no completion write, and the run going on.

    With `irq_since`, the failed interrupt write must be the only one since that cycle. With
    `run_end`, the end of the loaded run must write no completion either.
    """
    dut = env.dut
    for _ in range(200):
        status = await env.read_reg(D.REG_STATUS)
        if status >> D.STATUS_FATAL_BIT & 1:
            break
        await ClockCycles(dut.clk, 10)
    env.soft(status >> D.STATUS_FATAL_BIT & 1, f"{name}: STATUS.FATAL not set (STATUS {status:#x})")
    env.soft(status >> D.STATUS_READY_BIT & 1, f"{name}: STATUS.READY cleared by the fatal error (STATUS {status:#x})")
    seen_cause = await env.read_reg(D.REG_FATAL_CAUSE)
    env.soft(seen_cause == cause, f"{name}: FATAL_CAUSE is {seen_cause}, expected {cause}")
    mark = env.cycle

    # Ring a doorbell that must fetch nothing
    head = await env.read_reg(D.REG_SQ_HEAD)
    tail = await env.read_reg(D.REG_CQ_TAIL)
    await env.post(bad_handle(env, 51))
    await env.doorbell()
    await ClockCycles(dut.clk, 6000)
    env.soft(not log.sq_reads(mark), f"{name}: submission ring read after the fatal error: {log.sq_reads(mark)[:2]}")
    env.soft(not log.cq_writes(mark), f"{name}: completion written after the fatal error: {log.cq_writes(mark)[:2]}")
    env.soft(await env.read_reg(D.REG_SQ_HEAD) == head, f"{name}: SQ_HEAD moved after the fatal error")
    env.soft(await env.read_reg(D.REG_CQ_TAIL) == tail, f"{name}: CQ_TAIL moved after the fatal error")

    # Wait for the loaded schedule to finish its copies
    if dest is not None:
        for _ in range(100):
            if env.mem.read(dest.addr, dest.size) == env.model.memory.read(dest.addr, dest.size):
                break
            await ClockCycles(dut.clk, 200)
        await expect_bytes(env, dest.addr, dest.size, f"{name}: copies after the fatal error")

    # Give the finished run time to post its completion, which must not be written
    if run_end:
        await ClockCycles(dut.clk, 1500)
        entries = [f"cycle {cycle}: {entry}" for cycle, entry, _ in log.cq_written if cycle >= mark]
        env.soft(not log.cq_writes(mark), f"{name}: completion written after the fatal error (error response at cycle {fault_cycle}): {entries[:2]}")
        tail_after = await env.read_reg(D.REG_CQ_TAIL)
        env.soft(tail_after == tail, f"{name}: CQ_TAIL moved from {tail} to {tail_after} after the run ended")
    if irq_since is not None:
        written = log.irq_writes(irq_since)
        env.soft(len(written) == 1, f"{name}: interrupt writes at {written} since IRQ_CTRL was set, expected only the failed one")

    # Count the interrupts after the error
    writes = log.irq_writes(fault_cycle - 2)
    if forced:
        env.soft(len(writes) == 1, f"{name}: {len(writes)} interrupt writes after the fatal error, expected 1")
        if writes:
            env.soft(writes[0] - fault_cycle <= IRQ_LATENCY, f"{name}: interrupt {writes[0] - fault_cycle} cycles after the error response")
    else:
        env.soft(not log.irq_writes(fault_cycle + 1), f"{name}: interrupt written after an interrupt write error")
    dut._log.info("%s: FATAL_CAUSE %d, %d interrupt writes after the error", name, seen_cause, len(writes))

    # Clear FATAL by reset only
    await env.write_reg(D.REG_CONTROL, 1 << D.CONTROL_ENABLE_BIT)
    status = await env.read_reg(D.REG_STATUS)
    env.soft(status >> D.STATUS_FATAL_BIT & 1, f"{name}: STATUS.FATAL cleared without a reset")
    await env.reset()
    env.clear_errors()
    env.mem.slow_reads.clear()
    status = await env.read_reg(D.REG_STATUS)
    cause_after = await env.read_reg(D.REG_FATAL_CAUSE)
    env.soft(not status >> D.STATUS_FATAL_BIT & 1, f"{name}: STATUS.FATAL still set after reset")
    env.soft(cause_after == 0, f"{name}: FATAL_CAUSE {cause_after} after reset")
    await env.setup_rings()
    handle = await env.load(nop_chain(5))
    cqe = await env.run(handle)
    env.soft(cqe.status == D.ST_OK, f"{name}: run after reset completed {status_name(cqe.status)}")


@top_test(cycles=200_000)
async def fatal_sq_read(dut):
    """SLVERR and DECERR on a submission ring read: FATAL cause 1 and one forced interrupt."""
    env = await start(dut, read_latency=16, write_latency=8)
    log = PortLog(env)
    IrqContent(env)
    rand = rng("fatal_sq_read")
    for resp in (AxiResp.SLVERR, AxiResp.DECERR):
        name = f"submission read {resp.name}"
        dest = await _fatal_setup(env, log, rand)
        await ClockCycles(dut.clk, 200)

        # Fail the beat that holds the next entry
        slot = env.sq_tail
        line = SQ_BASE + slot * SQE_BYTES // D.BEAT_BYTES * D.BEAT_BYTES
        env.mem.inject_read_error(line, line + D.BEAT_BYTES, resp)
        marker = len(log.read_errors)
        await env.post(bad_handle(env))
        await env.doorbell()
        for _ in range(polls(env)):
            if len(log.read_errors) > marker:
                break
            await ClockCycles(dut.clk, 8)
        assert len(log.read_errors) > marker, f"{name}: the failing ring read was never answered"
        fault_cycle = log.read_errors[marker][0]
        await _after_fatal(env, log, name, D.FATAL_SQ_READ, dest, fault_cycle, forced=True)
    env.finish()


@top_test(cycles=200_000)
async def fatal_cq_write(dut):
    """SLVERR and DECERR on a completion write: FATAL cause 2 and one forced interrupt."""
    env = await start(dut, read_latency=16, write_latency=8)
    log = PortLog(env)
    IrqContent(env)
    rand = rng("fatal_cq_write")
    for resp in (AxiResp.SLVERR, AxiResp.DECERR):
        name = f"completion write {resp.name}"
        dest = await _fatal_setup(env, log, rand)
        await ClockCycles(dut.clk, 200)

        # Fail the beat of the next completion slot
        line = CQ_BASE + env.cq_head * CQE_BYTES // D.BEAT_BYTES * D.BEAT_BYTES
        env.mem.inject_write_error(line, line + D.BEAT_BYTES, resp)
        marker = len(log.responses)
        await env.post(bad_handle(env))
        await env.doorbell()
        fault_cycle = None
        for _ in range(polls(env)):
            failed = [cycle for cycle, addr, code in log.responses[marker:] if code and addr == line]
            if failed:
                fault_cycle = failed[0]
                break
            await ClockCycles(dut.clk, 8)
        assert fault_cycle is not None, f"{name}: the failing completion write was never answered"
        await _after_fatal(env, log, name, D.FATAL_CQ_WRITE, dest, fault_cycle, forced=True)
    env.finish()


async def _irq_write_fault(env, log, rand, resp, run_end=False):
    """Fail the interrupt write with `resp`: FATAL cause 3 and no interrupt after it.

    Without `run_end` the copies run long enough to end after the fatal checks' window.
    """
    dut = env.dut
    name = f"interrupt write {resp.name}"
    dest = await _fatal_setup(env, log, rand, slow_latency=3000 if run_end else 6000)
    await set_irq(env, True, 2, 0)
    since = env.cycle
    env.mem.inject_write_error(log.irq_line, log.irq_line + D.BEAT_BYTES, resp)
    marker = len(log.responses)
    await env.submit(bad_handle(env), bad_handle(env))
    fault_cycle = None
    for _ in range(polls(env)):
        failed = [(cycle, code) for cycle, addr, code in log.responses[marker:] if code and addr == log.irq_line]
        if failed:
            fault_cycle, code = failed[0]
            break
        await ClockCycles(dut.clk, 8)
    assert fault_cycle is not None, f"{name}: the interrupt write was never answered"
    env.soft(code == resp, f"{name}: the memory answered {code}, not {int(resp)}")
    await _after_fatal(env, log, name, D.FATAL_IRQ_WRITE, dest, fault_cycle, forced=False, irq_since=since, run_end=run_end)


async def _ring_fault(env, log, cause, resp):
    """Fail the next submission read or completion write with `resp`; return the cycle of the error response."""
    if cause == D.FATAL_SQ_READ:
        line = SQ_BASE + env.sq_tail * SQE_BYTES // D.BEAT_BYTES * D.BEAT_BYTES
        env.mem.inject_read_error(line, line + D.BEAT_BYTES, resp)
    else:
        line = CQ_BASE + env.cq_head * CQE_BYTES // D.BEAT_BYTES * D.BEAT_BYTES
        env.mem.inject_write_error(line, line + D.BEAT_BYTES, resp)
    reads, responses = len(log.read_errors), len(log.responses)
    await env.post(bad_handle(env))
    await env.doorbell()
    for _ in range(polls(env)):
        if cause == D.FATAL_SQ_READ and len(log.read_errors) > reads:
            return log.read_errors[reads][0]
        failed = [cycle for cycle, addr, code in log.responses[responses:] if code and addr == line]
        if cause != D.FATAL_SQ_READ and failed:
            return failed[0]
        await ClockCycles(env.dut.clk, 8)
    raise AssertionError(f"the failing ring access for cause {cause} was never answered")


@top_test(cycles=100_000)
async def fatal_ring_run_end(dut):
    """A run that ends after a ring error, on a submission read and on a completion write: no completion written."""
    env = await start(dut, read_latency=16, write_latency=8)
    log = PortLog(env)
    IrqContent(env)
    rand = rng("fatal_ring_run_end")
    for cause, resp in ((D.FATAL_SQ_READ, AxiResp.SLVERR), (D.FATAL_CQ_WRITE, AxiResp.DECERR)):
        dest = await _fatal_setup(env, log, rand)
        await ClockCycles(dut.clk, 200)
        fault_cycle = await _ring_fault(env, log, cause, resp)
        await _after_fatal(env, log, f"cause {cause} {resp.name}", cause, dest, fault_cycle, forced=True, run_end=True)
    env.finish()


@top_test(cycles=100_000)
async def irq_write_error(dut):
    """SLVERR on the interrupt write itself: FATAL cause 3 and no further interrupt."""
    env = await start(dut, read_latency=16, write_latency=8)
    await _irq_write_fault(env, PortLog(env), rng("irq_write_error"), AxiResp.SLVERR)
    env.finish()


@top_test(cycles=100_000)
async def irq_write_decerr(dut):
    """DECERR on the interrupt write itself: FATAL cause 3 and no further interrupt."""
    env = await start(dut, read_latency=16, write_latency=8)
    await _irq_write_fault(env, PortLog(env), rng("irq_write_decerr"), AxiResp.DECERR)
    env.finish()


@top_test(cycles=100_000)
async def irq_write_run_end(dut):
    """A run that ends after an interrupt write error, SLVERR and DECERR: no completion written."""
    env = await start(dut, read_latency=16, write_latency=8)
    log = PortLog(env)
    rand = rng("irq_write_run_end")
    for resp in (AxiResp.SLVERR, AxiResp.DECERR):
        await _irq_write_fault(env, log, rand, resp, run_end=True)
    env.finish()


# Abort


@top_test(cycles=200_000)
async def abort_handle_states(dut):
    """ABORT on a running, an idle, an aborting and an unloaded handle, and UNLOAD after ABORT."""
    env = await start(dut, read_latency=16, write_latency=8)
    log = PortLog(env)
    rand = rng("abort_handle_states")
    env.mem.set_read_latency(SLOW_BASE, SLOW_BASE + SLOW_BYTES, 2000)
    source = Buffer(SLOW_BASE, 64 * 1024)
    dest = Buffer(DATA_BASE + 0x40_0000, 64 * 1024)
    env.write_host(source.addr, fill(rand, source.size))
    image = copy_chain([(source, 16384 * i, dest, 16384 * i, 16384) for i in range(4)])
    busy = await env.load(image)
    idle = await env.load(nop_chain(4))

    # Abort idle and free handles
    dut._log.info("ABORT of an idle, a free and an out-of-range handle")
    await env.command(abort(idle, env.next_cookie()), abort(17, env.next_cookie()), abort(D.SCHED_COUNT + 3, env.next_cookie()))

    # Abort a running handle and command it while it aborts
    dut._log.info("ABORT of a running handle, then commands while it aborts")
    (run_expect,) = await env.submit(run(busy, env.next_cookie()))
    for _ in range(400):
        if any(SLOW_BASE <= addr < SLOW_BASE + SLOW_BYTES for _, _, addr, _ in log.reads):
            break
        await ClockCycles(dut.clk, 4)
    else:
        raise AssertionError("the copies never started reading")
    env.model.run_unfinished(busy)
    await env.post(abort(busy, env.next_cookie()))
    env.model.run_unfinished(busy)
    for command in (abort(busy, env.next_cookie()), run(busy, env.next_cookie()), unload(busy, env.next_cookie())):
        await env.post(command)
    await env.doorbell()
    await env.collect(5, limit=20_000)
    env.soft(run_expect.cookie not in env.model.pending, "the aborted RUN did not complete")

    # Unload after the abort and load again
    dut._log.info("UNLOAD after ABORT")
    await env.command(unload(busy, env.next_cookie()))
    await env.command(abort(busy, env.next_cookie()), run(busy, env.next_cookie()))
    again = await env.load(image)
    env.soft(again == busy, f"load after UNLOAD got handle {again}, expected {busy}")
    env.write_host(source.addr, fill(rand, source.size))
    cqe = await env.run(again, limit=60_000)
    env.soft(cqe.status == D.ST_OK, f"run after ABORT and UNLOAD: {cqe}")
    await expect_bytes(env, dest.addr, dest.size, "copies after ABORT and UNLOAD")

    # Abort again while an AXI_READ abort drains
    dut._log.info("ABORT while an error abort drains")
    bad = SLOW_BASE + 3 * 2048
    env.mem.set_read_latency(bad, bad + 2048, 40)
    env.inject_read_error(bad + 128, bad + 256)
    await env.submit(run(again, env.next_cookie()))
    for _ in range(500):
        if log.read_errors:
            break
        await ClockCycles(dut.clk, 4)
    else:
        raise AssertionError("the failing read was never answered")
    env.soft(log.outstanding_reads() > 0, "no read outstanding when the error came, so the abort cannot be shown draining")
    env.model.run_unfinished(again)
    await env.command(abort(again, env.next_cookie()), run(again, env.next_cookie()), unload(again, env.next_cookie()))
    await env.collect(1, limit=20_000)
    env.clear_errors()
    cqe = await env.run(again, limit=60_000)
    env.soft(cqe.status == D.ST_OK, f"run after the AXI_READ abort: {cqe}")
    await expect_bytes(env, dest.addr, dest.size, "copies after the AXI_READ abort")
    await wait_cq_settled(env)
    await expect_counters(env, {index: env.model.counter(index) for index in range(4)}, "end")
    env.finish()


@top_test(cycles=300_000)
async def abort_race_sweep(dut):
    """ABORT taken around the cycle where the run ends: each outcome consistent, and the handle reruns."""
    env = await start(dut, read_latency=16, write_latency=8)
    log = PortLog(env)
    rand = rng("abort_race_sweep")
    source = Buffer(DATA_BASE, 4096)
    dest = Buffer(DATA_BASE + 0x10_0000, 4096)
    image = copy_chain([(source, 0, dest, 0, 2048), (source, 2048, dest, 2048, 2048)])
    handle = await env.load(image)

    # Time a run from its doorbell to its completion write
    env.write_host(source.addr, fill(rand, source.size))
    await env.post(run(handle, env.next_cookie()))
    rung = env.cycle
    await env.doorbell()
    await env.collect(1)
    length = log.cq_writes(rung)[0][0] - rung
    dut._log.info("run takes %d cycles from its doorbell to its completion write", length)

    async def attempt(delay):
        """RUN, then ABORT `delay` cycles after its doorbell; return the RUN status, then rerun."""
        env.write_host(source.addr, fill(rand, source.size))
        await env.post(run(handle, env.next_cookie()))
        await env.doorbell()
        await ClockCycles(dut.clk, delay)
        command = abort(handle, env.next_cookie())
        await env._sq_space()
        env.model.abort_race(command)
        slot = env.sq_tail % (1 << env.sq_log2)
        env.mem.write(SQ_BASE + slot * SQE_BYTES, command.encode())
        env.sq_tail = (env.sq_tail + 1) % (1 << env.sq_log2)
        await env.doorbell()
        seen = {}
        for _ in range(2):
            cqe = await env.next_completion(20_000)
            await env.write_reg(D.REG_CQ_HEAD, env.cq_head)
            seen[cqe.opcode] = cqe
            if cqe.opcode == D.CMD_RUN:
                env.soft(env.model.run_outcome_allowed(cqe), f"delay {delay}: RUN completed {cqe}")
                env.model.retire(cqe.cookie, cqe)
            else:
                env.check(cqe)
        env.soft(set(seen) == {D.CMD_RUN, D.CMD_ABORT}, f"delay {delay}: completions {[str(c) for c in seen.values()]}")
        outcome = seen.get(D.CMD_RUN)
        if outcome is not None and outcome.status == D.ST_OK:
            await expect_bytes(env, dest.addr, dest.size, f"delay {delay}: finished run")

        # Rerun the handle to a correct result
        env.write_host(source.addr, fill(rand, source.size))
        await env.run(handle)
        await expect_bytes(env, dest.addr, dest.size, f"delay {delay}: rerun")
        await wait_cq_settled(env)
        name = status_name(outcome.status) if outcome else "none"
        await expect_counters(env, {index: env.model.counter(index) for index in (D.CNT_RUNS_FINISHED, D.CNT_ABORTS)}, f"delay {delay}, RUN {name}")
        return name

    # Sweep coarsely, then cycle by cycle where the outcome changes
    lead = max(0, env.mem.read_latency - 16)
    outcomes = await sweep_crossing(attempt, max(0, length - 150 - lead), length + 10, 8 + lead // 16, lambda outcome: outcome)
    dut._log.info("ABORT delay and RUN outcome: %s", outcomes)
    kinds = {outcome for _, outcome in outcomes}
    env.soft(kinds == {"OK", "ABORTED"}, f"the sweep did not cross the end of the run: outcomes {sorted(kinds)}")
    await wait_cq_settled(env)
    await expect_counters(env, {index: env.model.counter(index) for index in range(4)}, "end")
    env.finish()


async def sweep_crossing(attempt, first, last, step, kind):
    """(delay, outcome) of `attempt` from `first` to `last` by `step`, then at every delay where `kind` of the outcome changes.

    A step wider than 8 is halved down to 8 around the change first, so a slow host memory costs few attempts more.
    """
    outcomes = []
    for delay in range(first, last, step):
        outcomes.append((delay, await attempt(delay)))
    change = next((index for index in range(1, len(outcomes)) if kind(outcomes[index][1]) != kind(outcomes[index - 1][1])), None)
    if change is not None:
        low, high = outcomes[change - 1][0], outcomes[change][0]
        before = kind(outcomes[change - 1][1])
        while high - low > 8:
            middle = (low + high) // 2
            outcome = await attempt(middle)
            outcomes.append((middle, outcome))
            if kind(outcome) == before:
                low = middle
            else:
                high = middle
        for delay in range(low + 1, high):
            outcomes.append((delay, await attempt(delay)))
    outcomes.sort()
    return outcomes


async def _copy_load(env, rand, count=4, latency=1500):
    """`count` schedules of two parallel 64 KB copies from slow memory, so that together they fill the read window."""
    env.mem.set_read_latency(SLOW_BASE, SLOW_BASE + SLOW_BYTES, latency)
    env.mem.reorder = True
    jobs = []
    for index in range(count):
        source = Buffer(SLOW_BASE + index * 0x4_0000, 128 * 1024)
        dest = Buffer(DATA_BASE + 0x80_0000 + index * 0x4_0000, 128 * 1024)
        env.write_host(source.addr, fill(rand, source.size))
        env.write_host(dest.addr, bytes(dest.size))
        image = parallel_copies(source, dest, 2, 64 * 1024)
        jobs.append((await env.load(image), image, source, dest))
    return jobs


async def _fill_read_window(env, log, jobs, want):
    """RUN every schedule and wait until `want` reads are outstanding; return the RUN expects."""
    expects = await env.submit(*[run(handle, env.next_cookie()) for handle, _, _, _ in jobs])
    await _wait_reads(env, log, want)
    return expects


async def _wait_reads(env, log, want, limit=4000):
    for _ in range(limit // 2):
        if log.outstanding_reads() >= want:
            return
        await ClockCycles(env.dut.clk, 2)
    raise AssertionError(f"at most {log.peak_reads} reads were ever outstanding, not {want}, so the case cannot be built")


async def _post_raw(env, command, ring=True):
    """Post a command outside the model, which does not cover receives."""
    await env._sq_space()
    slot = env.sq_tail % (1 << env.sq_log2)
    env.mem.write(SQ_BASE + slot * SQE_BYTES, command.encode())
    env.sq_tail = (env.sq_tail + 1) % (1 << env.sq_log2)
    if ring:
        await env.doorbell()
    return command.cookie


async def _take(env, cookies, limit=100_000):
    """Completions of `cookies`, in any order, by cookie."""
    seen = {}
    while len(seen) < len(cookies):
        cqe = await env.next_completion(limit)
        await env.write_reg(D.REG_CQ_HEAD, env.cq_head)
        if cqe.cookie not in cookies or cqe.cookie in seen:
            raise AssertionError(f"unexpected completion {cqe}")
        seen[cqe.cookie] = cqe
        env.log.info("%s", cqe)
    return seen


@top_test(cycles=300_000)
async def abort_64_reads(dut):
    """ABORT of a reduce receive with 64 operand reads outstanding, then an immediate rerun with new data."""
    import numpy as np
    from recv_data_bench import OPERAND, REMOTE, RESULT, check_reduction, operands, post_send, reduce_vertex, settle, setup

    # Fill the read window with a 256 KiB reduce receive, since copies hold fewer reads
    length = 256 * 1024
    fmt = D.FMT_FP64 if variant() else D.FMT_BF16
    env, transport, (peer,) = await setup(dut, read_latency=16, write_latency=8, transport_latency=(16, 32))
    log = PortLog(env)
    env.mem.set_read_latency(OPERAND, OPERAND + length, 1500)
    generator = np.random.default_rng(64)
    operand, received = operands(generator, fmt, length)
    env.write_host(OPERAND, operand)
    post_send(peer, 21, received, REMOTE)
    image = ScheduleImage(buffers=[Buffer(OPERAND, length), Buffer(RESULT, length)], root=[0])
    image.add(reduce_vertex(fmt, 1, 21, length))
    handle = await env.load(image)

    run_cookie = await _post_raw(env, run(handle, env.next_cookie()))
    await _wait_reads(env, log, 64)
    dut._log.info("ABORT of handle %d with %d reads outstanding at cycle %d", handle, log.outstanding_reads(), env.cycle)
    abort_cookie = await _post_raw(env, abort(handle, env.next_cookie()))
    seen = await _take(env, {run_cookie, abort_cookie}, limit=40_000)
    env.soft(seen[abort_cookie].status == D.ST_OK, f"ABORT of the running receive: {seen[abort_cookie]}")
    aborted = seen[run_cookie]
    env.soft((aborted.status, aborted.error) == (D.ST_ABORTED, D.ERR_HOST_ABORT), f"RUN after the ABORT: {aborted}")

    # Check that every read of the run returned before its ABORTED completion
    written = await log.cq_response_of(run_cookie)
    ends = {}
    for cycle, addr in log.read_ends:
        ends.setdefault(addr, []).append(cycle)
    run_reads = [(cycle, addr) for cycle, _, addr, _ in log.reads if OPERAND <= addr < OPERAND + length and cycle < written[0]]
    late = [addr for cycle, addr in run_reads if not any(cycle < end < written[0] for end in ends.get(addr, []))]
    env.soft(not late, f"the ABORTED completion was written with {len(late)} operand reads outstanding, first at {late[:1]}")
    dut._log.info("%d operand reads of the aborted run, %d outstanding at its completion", len(run_reads), len(late))

    # Rerun at once with new received data
    _, received = operands(generator, fmt, length)
    post_send(peer, 21, received, REMOTE + 0x10_0000)
    rerun_cookie = await _post_raw(env, run(handle, env.next_cookie()))
    seen = await _take(env, {rerun_cookie}, limit=200_000)
    env.soft(seen[rerun_cookie].status == D.ST_OK, f"rerun after the abort: {seen[rerun_cookie]}")
    await settle(env, transport)
    check_reduction(env, fmt, operand, received, RESULT, "rerun after the abort")
    env.finish(transport_idle=False)


class AbortedReduce:
    """A 256 KiB reduce receive whose operand reads take 1,500 cycles, aborted with 64 of them outstanding."""

    LENGTH = 256 * 1024
    TAG = 21

    def __init__(self, dut):
        self.dut = dut

    async def start(self):
        import numpy as np
        from recv_data_bench import OPERAND, RESULT, operands, reduce_vertex, setup

        self.fmt = D.FMT_BF16
        self.operand_base = OPERAND
        self.result_base = RESULT
        self.env, self.transport, (self.peer,) = await setup(self.dut, read_latency=16, write_latency=8, transport_latency=(16, 32))
        self.log = PortLog(self.env)
        self.env.mem.set_read_latency(OPERAND, OPERAND + self.LENGTH, 1500)
        self.generator = np.random.default_rng(65)
        self.operands = operands
        self.operand, _ = operands(self.generator, self.fmt, self.LENGTH)
        self.env.write_host(OPERAND, self.operand)
        image = ScheduleImage(buffers=[Buffer(OPERAND, self.LENGTH), Buffer(RESULT, self.LENGTH)], root=[0])
        image.add(reduce_vertex(self.fmt, 1, self.TAG, self.LENGTH))
        self.handle = await self.env.load(image)
        self.sends = 0
        # Sends posted at the peer and not yet matched, oldest first
        self.queued = []
        await wait_cq_settled(self.env)
        self.base = await read_counters(self.env, range(4))
        self.expected = {index: 0 for index in range(4)}
        return self.env

    def offer_send(self):
        """Post a send with fresh data at the peer; return the data."""
        from recv_data_bench import REMOTE, post_send

        _, received = self.operands(self.generator, self.fmt, self.LENGTH)
        post_send(self.peer, self.TAG, received, REMOTE + self.sends * 0x10_0000)
        self.sends += 1
        return received

    def run_reads_open(self):
        return [addr for addr in self.log.open_reads.values() if self.operand_base <= addr < self.operand_base + self.LENGTH]

    def reads_open_at(self, since, cycle):
        """Operand reads issued from `since` that had not ended by `cycle`."""
        ends = {}
        for end, addr in self.log.read_ends:
            ends.setdefault(addr, []).append(end)
        issued = [(start, addr) for start, _, addr, _ in self.log.reads if since <= start < cycle and self.operand_base <= addr < self.operand_base + self.LENGTH]
        return [addr for start, addr in issued if not any(start < end < cycle for end in ends.get(addr, []))]

    async def fill_window(self, limit=4000):
        """Wait until 64 operand reads of the run are outstanding."""
        for _ in range(limit // 2):
            if len(self.run_reads_open()) >= READ_WINDOW:
                return
            await ClockCycles(self.dut.clk, 2)
        raise AssertionError(f"at most {self.log.peak_reads} reads were ever outstanding, not {READ_WINDOW} of the run, so the case cannot be built")

    async def completions(self, names, what, limit=40_000):
        """Completions of the cookies in `names`, in any order; on a time-out, say which are missing."""
        env = self.env
        seen = {}
        while len(seen) < len(names):
            try:
                cqe = await env.next_completion(limit)
            except AssertionError:
                missing = [name for cookie, name in names.items() if cookie not in seen]
                raise AssertionError(f"{what}: no completion for {missing} within {limit} cycles, seen {[str(cqe) for cqe in seen.values()]}") from None
            await env.write_reg(D.REG_CQ_HEAD, env.cq_head)
            if cqe.cookie not in names or cqe.cookie in seen:
                raise AssertionError(f"{what}: unexpected completion {cqe}")
            seen[cqe.cookie] = cqe
            env.log.info("%s: %s", what, cqe)
        return seen

    def count(self, commands, ok=0, aborted=0):
        self.expected[D.CNT_COMMANDS] += commands
        self.expected[D.CNT_COMPLETIONS] += commands
        self.expected[D.CNT_RUNS_FINISHED] += ok
        self.expected[D.CNT_ABORTS] += aborted

    async def taken(self, index, limit=6000):
        """Poll SQ_HEAD until it reaches `index`; return the cycle by which it had and the run reads open then."""
        env = self.env
        start_cycle = env.cycle
        while env.cycle - start_cycle < limit:
            head = await env.read_reg(D.REG_SQ_HEAD)
            if head == index:
                return env.cycle, self.run_reads_open()
        raise AssertionError(f"SQ_HEAD still {head}, not {index}, {limit} cycles after the doorbell ({len(self.run_reads_open())} run reads open)")

    async def abort_then_run(self, delay, what, edge=False):
        """RUN, ABORT at 64 reads outstanding, and RUN again in the same doorbell (`delay` None) or `delay` cycles after the ABORT was taken.

        Returns the status of the second RUN, the cycle by which the ABORT was taken and the cycle of the aborted RUN's completion.
        With `edge`, the second RUN may also be taken after the last read of the aborted run has ended.
        """
        env, log, handle = self.env, self.log, self.handle
        if not self.queued:
            self.queued.append(self.offer_send())
        self.queued.pop(0)
        since = env.cycle
        first = await _post_raw(env, run(handle, env.next_cookie()))
        await self.fill_window()
        open_reads = len(self.run_reads_open())
        rung = env.cycle
        stop = await _post_raw(env, abort(handle, env.next_cookie()), ring=delay is not None)
        if delay is None:
            stop_taken = None
        else:
            stop_taken, _ = await self.taken(env.sq_tail)
            await ClockCycles(self.dut.clk, delay)
        self.queued.append(self.offer_send())
        posted = env.cycle
        second = await _post_raw(env, run(handle, env.next_cookie()))
        taken_by, still_open = await self.taken(env.sq_tail)
        env.log.info(
            "%s: ABORT rung at cycle %d with %d run reads open and taken by %s, RUN rung at %d and taken by %d with %d run reads open",
            what,
            rung,
            open_reads,
            stop_taken,
            posted,
            taken_by,
            len(still_open),
        )

        # Expect BUSY while a read of the aborted run is outstanding, because the abort is still draining
        if not still_open and not edge:
            raise AssertionError(f"{what}: every read of the aborted run had ended by cycle {taken_by}, when the second RUN was taken, so the case cannot be built")
        seen = await self.completions({first: "aborted RUN", stop: "ABORT", second: "RUN behind the ABORT"}, what, limit=200_000)
        checks = (
            (stop, D.CMD_ABORT, D.ST_OK, 0, "ABORT of the running handle"),
            (first, D.CMD_RUN, D.ST_ABORTED, D.ERR_HOST_ABORT, "aborted RUN"),
        )
        for cookie, opcode, status, error, name in checks:
            cqe = seen[cookie]
            env.soft(
                (cqe.opcode, cqe.status, cqe.handle, cqe.error, cqe.detail) == (opcode, status, handle, error, 0),
                f"{what}: {name} completed {cqe}, expected {status_name(status)} {error_name(error)} on handle {handle}",
            )
        first_written = (await log.cq_response_of(first))[0]
        second_written = (await log.cq_response_of(second))[0]
        late = self.reads_open_at(since, first_written)
        env.soft(not late, f"{what}: the aborted RUN was written at cycle {first_written} with {len(late)} run reads outstanding, first at {late[:1]}")

        # Check the second RUN against the state of the handle when it was taken
        cqe = seen[second]
        outcome = (cqe.opcode, cqe.status, cqe.handle, cqe.error, cqe.detail)
        if outcome == (D.CMD_RUN, D.ST_BUSY, handle, 0, 0):
            self.count(3, aborted=1)
            if still_open:
                env.soft(second_written < first_written, f"{what}: the refused RUN was written at cycle {second_written}, after the aborted one at {first_written}")
            else:
                # Near the end of the drain only a fetch after the aborted RUN's completion proves the handle idle
                fetched = [cycle for cycle, _, _, _ in log.sq_reads(posted)]
                env.soft(
                    fetched and fetched[0] <= first_written,
                    f"{what}: RUN fetched from cycle {fetched[:1]}, after the aborted RUN's completion was written at cycle {first_written}, completed BUSY",
                )
        elif outcome == (D.CMD_RUN, D.ST_OK, handle, 0, 0) and not still_open:
            self.count(3, ok=1, aborted=1)
            env.soft(first_written < second_written, f"{what}: the RUN started by cycle {taken_by}, before the abort completed at cycle {first_written}")
            await self.check_result(self.queued.pop(0), f"{what}: RUN taken after the drain")
        else:
            expected = "BUSY" if still_open else "BUSY, or OK after the drain"
            env.soft(False, f"{what}: RUN behind the ABORT, taken by cycle {taken_by} with {len(still_open)} run reads open, completed {cqe}, expected {expected}")
        return status_name(cqe.status), stop_taken, first_written

    async def check_result(self, received, what):
        from recv_data_bench import check_reduction, settle

        await settle(self.env, self.transport)
        check_reduction(self.env, self.fmt, self.operand, received, self.result_base, what)

    async def rerun(self, what):
        """A further RUN, checked against the model for every byte."""
        env = self.env
        if not self.queued:
            self.queued.append(self.offer_send())
        cookie = await _post_raw(env, run(self.handle, env.next_cookie()))
        seen = await self.completions({cookie: "further RUN"}, what, limit=200_000)
        self.count(1, ok=1)
        env.soft(seen[cookie].status == D.ST_OK, f"{what}: {seen[cookie]}")
        await self.check_result(self.queued.pop(0), what)

    async def finish(self):
        env = self.env
        await wait_cq_settled(env)
        await expect_counters(env, {index: self.base[index] + self.expected[index] for index in range(4)}, "end")
        env.finish(transport_idle=False)


@top_test(cycles=100_000)
async def abort_run_same_doorbell(dut):
    """ABORT with 64 reads outstanding and a RUN of its handle right behind it in one doorbell."""
    case = AbortedReduce(dut)
    await case.start()
    await case.abort_then_run(None, "same doorbell")
    await case.rerun("RUN after the abort")
    await case.finish()


@top_test(cycles=200_000)
async def abort_run_sweep(dut):
    """ABORT with 64 reads outstanding and a RUN of its handle rung 1 to 320 cycles after the ABORT was taken."""
    case = AbortedReduce(dut)
    await case.start()
    for delay in (1, 2, 3, 4, 6, 9, 13, 20, 32, 48, 72, 108, 160, 240, 320):
        await case.abort_then_run(delay, f"RUN {delay} cycles behind")
    await case.rerun("RUN after the sweep")
    await case.finish()


@top_test(cycles=400_000)
async def abort_run_drain_edge(dut):
    """A RUN rung around the end of an abort's drain: BUSY while the abort drains, a normal run once it has completed."""
    case = AbortedReduce(dut)
    await case.start()

    # Measure the drain from the ABORT's take to the aborted RUN's completion
    _, stop_taken, first_written = await case.abort_then_run(1, "drain measurement")
    drain = first_written - stop_taken
    dut._log.info("abort drain: about %d cycles from the ABORT's take to the aborted RUN's completion write", drain)

    # Sweep coarsely across the end of the drain, then halve the step where the outcome changes
    outcomes = {}
    for delay in range(max(1, drain - 256), drain + 192, 64):
        outcomes[delay] = (await case.abort_then_run(delay, f"RUN {delay} cycles behind", edge=True))[0]
    ordered = sorted(outcomes)
    change = next((index for index in range(1, len(ordered)) if outcomes[ordered[index]] != outcomes[ordered[index - 1]]), None)
    if change is not None:
        low, high = ordered[change - 1], ordered[change]
        while high - low > 2:
            middle = (low + high) // 2
            outcomes[middle] = (await case.abort_then_run(middle, f"RUN {middle} cycles behind", edge=True))[0]
            if outcomes[middle] == outcomes[low]:
                low = middle
            else:
                high = middle
    dut._log.info("delay after the ABORT's take and outcome of the RUN behind it: %s", sorted(outcomes.items()))
    kinds = set(outcomes.values())
    case.env.soft(kinds == {"BUSY", "OK"}, f"the sweep did not cross the end of the drain: outcomes {sorted(kinds)}")
    await case.rerun("RUN after the sweep")
    await case.finish()


# Errors on copies


async def _copy_error(dut, side):
    """SLVERR and DECERR on a copy's reads or writes abort only its schedule."""
    env = await start(dut, read_latency=100, write_latency=60)
    PortLog(env)
    rand = rng(f"copy_{side}_errors")
    victim_source = Buffer(DATA_BASE, 32 * 1024)
    victim_dest = Buffer(DATA_BASE + 0x10_0000, 32 * 1024)
    other_source = Buffer(DATA_BASE + 0x20_0000, 32 * 1024)
    other_dest = Buffer(DATA_BASE + 0x30_0000, 32 * 1024)
    victim = await env.load(copy_chain([(victim_source, 8192 * i, victim_dest, 8192 * i, 8192) for i in range(4)]))
    other = await env.load(copy_chain([(other_source, 4096 * i, other_dest, 4096 * i, 4096) for i in range(8)]))
    code = D.ERR_AXI_READ if side == "read" else D.ERR_AXI_WRITE
    for resp in (AxiResp.SLVERR, AxiResp.DECERR):
        env.write_host(victim_source.addr, fill(rand, victim_source.size))
        env.write_host(other_source.addr, fill(rand, other_source.size))
        env.write_host(other_dest.addr, bytes(other_dest.size))

        # Fail one beat in the middle of the second copy
        bad = (victim_source.addr if side == "read" else victim_dest.addr) + 8192 + 3072
        if side == "read":
            env.inject_read_error(bad, bad + 128, resp)
        else:
            env.inject_write_error(bad, bad + 128, resp)
        expects = await env.submit(run(victim, env.next_cookie()), run(other, env.next_cookie()))
        env.soft(expects[0].status == D.ST_ABORTED and expects[0].error == code, f"model expects {expects[0]}")
        await env.collect(2, limit=60_000)
        await expect_bytes(env, other_dest.addr, other_dest.size, f"{side} {resp.name}: the other schedule")
        dut._log.info("%s %s: victim aborted with %s, the other schedule finished", side, resp.name, error_name(code))

        # Rerun the aborted schedule
        env.clear_errors()
        cqe = await env.run(victim, limit=60_000)
        env.soft(cqe.status == D.ST_OK, f"{side} {resp.name}: rerun {cqe}")
        await expect_bytes(env, victim_dest.addr, victim_dest.size, f"{side} {resp.name}: rerun")
    await wait_cq_settled(env)
    await expect_counters(env, {index: env.model.counter(index) for index in range(4)}, "end")
    env.finish()


@top_test(cycles=200_000)
async def copy_read_errors(dut):
    """SLVERR and DECERR on R of a copy: AXI_READ for its schedule only."""
    await _copy_error(dut, "read")


@top_test(cycles=200_000)
async def copy_write_errors(dut):
    """SLVERR and DECERR on B of a copy: AXI_WRITE for its schedule only."""
    await _copy_error(dut, "write")


# Counters


class Snapshots:
    """Counter snapshots with the cycles before and after the COUNTER_SELECT write."""

    def __init__(self, env):
        self.env = env
        self.taken = {}

    async def take(self, index, hold_check=False):
        env = self.env
        before = env.cycle
        await env.write_reg(D.REG_COUNTER_SELECT, index)
        after = env.cycle
        low = await env.read_reg(D.REG_COUNTER_LO)
        high = await env.read_reg(D.REG_COUNTER_HI)
        if hold_check:
            await ClockCycles(env.dut.clk, 100)
            again = await env.read_reg(D.REG_COUNTER_LO)
            env.soft(again == low, f"counter {index}: COUNTER_LO changed from {low} to {again} without a write")
        self.taken.setdefault(index, []).append((before, after, high << 32 | low))
        return high << 32 | low

    def check(self, index, lower, upper, name):
        """lower(cycle) and upper(cycle) bound the count at a snapshot written between the two cycles."""
        previous = 0
        for before, after, value in self.taken.get(index, []):
            low, high = lower(before), upper(after)
            self.env.soft(low <= value <= high, f"{name}: snapshot {value} between cycles {before} and {after} outside [{low}, {high}]")
            self.env.soft(value >= previous, f"{name}: snapshot {value} below the one before, {previous}")
            previous = value
        self.env.log.info("%s: %d snapshots, values %s", name, len(self.taken.get(index, [])), [v for _, _, v in self.taken.get(index, [])][:12])


def _count_before(cycles, limit):
    return sum(1 for cycle in cycles if cycle < limit)


@top_test(cycles=300_000)
async def counters_host_events(dut):
    """COMMANDS, COMPLETIONS, RUNS_FINISHED, ABORTS and INTERRUPTS read while they move."""
    env = await start(dut, read_latency=24, write_latency=12)
    log = PortLog(env)
    rand = rng("counters_host_events")
    await set_irq(env, True, 2, 0)
    quick = await env.load(nop_chain(20))
    stuck = await env.load(cycle_graph())
    snapshots = Snapshots(env)
    done = {"flag": False}

    async def reader():
        while not done["flag"]:
            for index in (D.CNT_COMMANDS, D.CNT_COMPLETIONS, D.CNT_RUNS_FINISHED, D.CNT_ABORTS, D.CNT_INTERRUPTS):
                await snapshots.take(index, hold_check=rand.random() < 0.1)
            await ClockCycles(dut.clk, rand.randint(0, 40))

    task = cocotb.start_soon(reader())
    for round_index in range(12):
        if round_index % 3 == 2:
            await env.submit(run(stuck, env.next_cookie()))
            await ClockCycles(dut.clk, rand.randint(50, 300))
            await env.submit(abort(stuck, env.next_cookie()))
            await env.collect(2)
        else:
            count = rand.randint(1, 4)
            await env.submit(run(quick, env.next_cookie()), *[bad_handle(env) for _ in range(count)])
            await env.collect(count + 1)
        await ClockCycles(dut.clk, rand.randint(0, 200))
    await wait_cq_settled(env)
    await ClockCycles(dut.clk, 200)
    done["flag"] = True
    await task

    # Bound each snapshot by the traffic at the ports
    cq = [(cycle, entry) for cycle, entry, _ in log.cq_written]
    cq_aw = [entry[0] for entry in log.cq_writes()]

    def responses_before(kind):
        def bound(cycle):
            return _count_before([c for c, entry in cq if kind(entry)], cycle - COUNTER_SLACK)

        return bound

    completions_before = responses_before(lambda entry: True)
    runs_ok = responses_before(lambda entry: entry.opcode == D.CMD_RUN and entry.status == D.ST_OK)
    runs_aborted = responses_before(lambda entry: entry.opcode == D.CMD_RUN and entry.status == D.ST_ABORTED)
    total_commands = env.model.counter(D.CNT_COMMANDS)
    snapshots.check(D.CNT_COMPLETIONS, completions_before, lambda c: _count_before(cq_aw, c + 1), "COMPLETIONS")
    snapshots.check(D.CNT_COMMANDS, completions_before, lambda c: total_commands, "COMMANDS")
    snapshots.check(D.CNT_RUNS_FINISHED, runs_ok, lambda c: env.model.counter(D.CNT_RUNS_FINISHED), "RUNS_FINISHED")
    snapshots.check(D.CNT_ABORTS, runs_aborted, lambda c: env.model.counter(D.CNT_ABORTS), "ABORTS")
    irq_aw = log.irq_writes()
    irq_b = log.irq_responses()
    snapshots.check(D.CNT_INTERRUPTS, lambda c: _count_before(irq_b, c - COUNTER_SLACK), lambda c: _count_before(irq_aw, c + 1), "INTERRUPTS")
    moved = [index for index, values in snapshots.taken.items() if len({v for _, _, v in values}) > 2]
    env.soft(len(moved) == 5, f"only counters {moved} were seen moving")
    await expect_counters(env, {index: env.model.counter(index) for index in range(4)}, "end")
    await expect_counters(env, {D.CNT_INTERRUPTS: len(irq_aw)}, "end")
    env.finish()


async def _message_setup(env):
    """Communicator 0 of the engine (rank 0) and one remote rank; INCARNATION and credits."""
    await env.write_reg(D.REG_INCARNATION, INCARNATION)
    await env.set_comm(0, 2, 0, 0)
    await env.set_peer(0, ENGINE_PEER)
    await env.set_peer(1, REMOTE_PEER)


@top_test(cycles=200_000)
async def counters_message_drops(dut):
    """STALE_DROPS and UNMATCHED_DROPS read while injected messages are dropped."""
    env = await start(dut, read_latency=24, write_latency=12)
    log = PortLog(env)
    rand = rng("counters_message_drops")
    await _message_setup(env)
    snapshots = Snapshots(env)
    kinds = {}
    accepted = {"stale": [], "unmatched": []}

    # Build messages that name nothing in the engine
    messages = []
    for index in range(60):
        choice = rand.choice(("snd_rdy", "rcv_rdy", "fin"))
        if choice == "snd_rdy":
            message = Message(SND_RDY, comm=0, src_rank=1, dst_rank=0, tag=1000 + index, snd_slot=index, snd_gen=0x900 | index, length=256, addr=0x9000_0000)
        elif choice == "rcv_rdy":
            message = Message(RCV_RDY, comm=0, src_rank=0, dst_rank=1, tag=2000 + index, rcv_slot=index, rcv_gen=0x900 | index)
        else:
            message = Message(FIN, comm=0, src_rank=0, dst_rank=1, tag=3000 + index, snd_slot=rand.randrange(4096), snd_gen=rand.randrange(4096), rcv_slot=index, rcv_gen=0x900)
        messages.append(("stale" if choice == "fin" else "unmatched", message))
    done = {"flag": False}

    async def reader():
        while not done["flag"]:
            for index in (D.CNT_STALE_DROPS, D.CNT_UNMATCHED_DROPS):
                await snapshots.take(index, hold_check=rand.random() < 0.1)
            await ClockCycles(dut.clk, rand.randint(0, 20))

    task = cocotb.start_soon(reader())
    first = len(log.handshakes["s_axis_ctl"])
    for kind, message in messages:
        env.ctl_source.send_nowait(AxiStreamFrame(message.to_bytes(), tuser=REMOTE_PEER))
        kinds.setdefault(kind, 0)
        kinds[kind] += 1
        await ClockCycles(dut.clk, rand.choice((1, 2, 10, 40, 120)))
    await env.ctl_source.wait()
    await ClockCycles(dut.clk, 400)
    done["flag"] = True
    await task

    # Match handshakes to messages in order
    cycles = log.handshakes["s_axis_ctl"][first:]
    env.soft(len(cycles) == len(messages), f"{len(cycles)} messages accepted of {len(messages)}")
    for (kind, _), cycle in zip(messages, cycles):
        accepted[kind].append(cycle)
    for index, kind, name in ((D.CNT_STALE_DROPS, "stale", "STALE_DROPS"), (D.CNT_UNMATCHED_DROPS, "unmatched", "UNMATCHED_DROPS")):
        times = accepted[kind]
        snapshots.check(index, lambda c, t=times: _count_before(t, c - 4 * COUNTER_SLACK), lambda c, t=times: _count_before(t, c + 1), name)
    await expect_counters(env, {D.CNT_STALE_DROPS: kinds.get("stale", 0), D.CNT_UNMATCHED_DROPS: kinds.get("unmatched", 0)}, "end")
    env.soft(env.wr_sink.empty() and env.ctl_sink.empty(), "the engine answered a message that names nothing")
    env.finish(transport_idle=False)


@top_test(cycles=200_000)
async def counters_wr_timeouts(dut):
    """WR_TIMEOUTS read while the SND_RDY work requests of four sends time out."""
    env = await start(dut, read_latency=24, write_latency=12)
    log = PortLog(env)
    rand = rng("counters_wr_timeouts")
    await _message_setup(env)
    timeout = 1500
    await env.write_reg(D.REG_WR_TIMEOUT, timeout)
    await env.write_reg(D.REG_CTL_CREDITS, 8)
    await env.write_reg(D.REG_BULK_CREDITS, 8)
    await env.write_reg(D.REG_CONTROL, 1 << D.CONTROL_ENABLE_BIT | 1 << D.CONTROL_CREDIT_LOAD_BIT)
    data = Buffer(DATA_BASE, 8192)
    image = ScheduleImage(buffers=[data])
    for index in range(4):
        image.add(Vertex(opcode=D.OPC_SEND, buf_a=0, off_a=1024 * index, length=1024, comm=0, rank=1, tag=70 + index))
    image.root = [0, 1, 2, 3]
    handle = await env.load(image)

    # RUN outside the model, which does not cover SEND
    cookie = env.next_cookie()
    await env._sq_space()
    slot = env.sq_tail % (1 << env.sq_log2)
    env.mem.write(SQ_BASE + slot * SQE_BYTES, run(handle, cookie).encode())
    env.sq_tail = (env.sq_tail + 1) % (1 << env.sq_log2)
    await env.doorbell()

    snapshots = Snapshots(env)
    end = env.cycle + timeout + 512 + 400
    while env.cycle < end:
        await snapshots.take(D.CNT_WR_TIMEOUTS)
        await ClockCycles(dut.clk, rand.randint(10, 40))
    requests = log.handshakes["m_axis_wr"]
    env.soft(len(requests) == 4, f"{len(requests)} work requests for 4 sends")
    snapshots.check(
        D.CNT_WR_TIMEOUTS,
        lambda c: _count_before(requests, c - timeout - 512 - COUNTER_SLACK),
        lambda c: _count_before(requests, c - timeout + 1),
        "WR_TIMEOUTS",
    )

    # Complete the timed-out requests so that the abort can end
    tags = []
    for _ in range(len(requests)):
        frame = env.wr_sink.recv_nowait() if not env.wr_sink.empty() else None
        if frame is not None:
            tags.append(WorkRequest.decode(bytes(frame.tdata)))
    env.soft(not log.cq_writes(log.handshakes["m_axis_wr"][0]), "RUN completed before the timed-out work requests completed")
    for wr in tags:
        env.cpl_source.send_nowait(AxiStreamFrame(TransportCompletion(wr.opcode, wr.tag, 0).to_bytes()))
    cqe = await env.next_completion(20_000)
    await env.write_reg(D.REG_CQ_HEAD, env.cq_head)
    env.soft(cqe.cookie == cookie and cqe.status == D.ST_ABORTED and cqe.error == D.ERR_WR_TIMEOUT, f"RUN with timed-out sends completed {cqe}")
    await expect_counters(env, {D.CNT_WR_TIMEOUTS: 4, D.CNT_ABORTS: 1}, "end")
    env.finish(transport_idle=False)


# Reset


class ReadyWatch:
    """STATUS polled back to back; the cycle before which READY was certainly 0."""

    def __init__(self, env):
        self.env = env
        self.not_ready_until = 0
        self.ready_at = None

    async def poll(self, limit=D.INIT_CYCLES + 200):
        env = self.env
        start_cycle = env.cycle
        while env.cycle - start_cycle < limit:
            issued = env.cycle
            status = await env.read_reg(D.REG_STATUS)
            if status >> D.STATUS_READY_BIT & 1:
                self.ready_at = env.cycle
                env.log.info("STATUS.READY read at cycle %d, %d cycles after the poll began", env.cycle, env.cycle - start_cycle)
                return
            self.not_ready_until = issued
        raise AssertionError(f"STATUS.READY not set {limit} cycles after reset")


async def release_with_accesses(env, log, name, write=False):
    """Release rst_n with an access offered on every subordinate port from the first cycle after."""
    dut = env.dut
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    released = env.cycle
    env.model.reset()
    env.sq_tail = env.sq_head = env.cq_head = 0
    env.cq_phase = 1
    env.image_next = IMAGE_BASE

    # Offer a transfer on each stream, which names nothing outstanding
    marks = {port: len(log.handshakes[port]) for port in ("s_axis_cpl", "s_axis_ctl", "s_axis_rxd")}
    env.cpl_source.send_nowait(AxiStreamFrame(TransportCompletion(D.WR_RDMA_READ, 77, 0).to_bytes()))
    message = Message(SND_RDY, comm=0, src_rank=1, dst_rank=0, tag=4242, snd_slot=5, snd_gen=0x905, length=128, addr=0x9000_0000)
    env.ctl_source.send_nowait(AxiStreamFrame(message.to_bytes(), tuser=REMOTE_PEER))
    env.rxd_source.send_nowait(AxiStreamFrame(bytes(range(128)), tuser=[77]))

    # Hold register accesses from the first cycle
    identity = cocotb.start_soon(env.read_reg(D.REG_ID, 100))
    writer = cocotb.start_soon(env.write_reg(D.REG_IRQ_DATA, 0x600D_F00D, 100)) if write else None
    watch = ReadyWatch(env)
    value = await identity
    env.soft(value == D.ID_VALUE, f"{name}: ID read from the first cycle after reset returned {value:#x}")
    if writer is not None:
        await writer
    await watch.poll()
    await ClockCycles(dut.clk, 64)
    if writer is not None:
        readback = await env.read_reg(D.REG_IRQ_DATA)
        env.soft(readback == 0x600D_F00D, f"{name}: IRQ_DATA written from the first cycle after reset reads {readback:#x}")
    dut._log.info("%s: released at cycle %d, READY read at %d", name, released, watch.ready_at)

    # Check each stream took its transfer only after READY
    for port, mark in marks.items():
        taken = log.handshakes[port][mark:]
        env.soft(taken, f"{name}: the transfer held on {port} was never accepted")
        if taken:
            env.soft(taken[0] >= watch.not_ready_until, f"{name}: {port} accepted at cycle {taken[0]}, before STATUS.READY (still 0 at {watch.not_ready_until})")
    taken = log.handshakes["s_axis_cpl"][marks["s_axis_cpl"] :]
    if taken:
        env.soft(taken[0] <= watch.ready_at, f"{name}: completion held since release accepted at cycle {taken[0]}, after STATUS.READY read 1 at {watch.ready_at}")
    early = [entry for entry in log.reads + log.writes if released <= entry[0] < watch.not_ready_until]
    env.soft(not early, f"{name}: m_axi request before STATUS.READY: {early[:2]}")
    dropped = await env.read_counter(D.CNT_UNMATCHED_DROPS)
    env.soft(dropped == 1, f"{name}: UNMATCHED_DROPS is {dropped} after the SND_RDY offered at release, expected 1")


async def assert_reset(env, log, cycles=6):
    """Assert rst_n and check that no handshake signal is high while it is low."""
    dut = env.dut
    mark = len(log.in_reset)
    await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, cycles)
    seen = log.in_reset[mark:]
    env.soft(not seen, f"ready or valid high while rst_n is low: {sorted({name for _, name in seen})}")


@top_test(cycles=200_000)
async def reset_during_fetch(dut):
    """Reset while a schedule image is fetched, with accesses on every port at release."""
    env = await start(dut, read_latency=16, write_latency=8)
    log = PortLog(env)
    env.mem.set_read_latency(IMAGE_BASE, IMAGE_BASE + 0x100_0000, 800)
    image = nop_chain(1500)
    addr, length = env.place_image(image)
    await env.submit(load(addr, length, env.next_cookie()))
    for _ in range(2000):
        if log.outstanding_reads() >= 4 and any(IMAGE_BASE <= a < IMAGE_BASE + 0x100_0000 for a in log.open_reads.values()):
            break
        await ClockCycles(dut.clk, 2)
    else:
        raise AssertionError("the image fetch never had reads outstanding")
    dut._log.info("reset with %d image reads outstanding", log.outstanding_reads())
    await assert_reset(env, log)
    await release_with_accesses(env, log, "reset during fetch")

    # Load and run the same image again
    env.mem.slow_reads.clear()
    await env.setup_rings()
    handle = await env.load(image)
    env.soft(handle == 0, f"first load after reset got handle {handle}")
    cqe = await env.run(handle)
    env.soft(cqe.status == D.ST_OK, f"run after reset: {cqe}")
    await wait_cq_settled(env)
    await expect_counters(env, {index: env.model.counter(index) for index in range(4)}, "after reset")
    env.finish()


@top_test(cycles=200_000)
async def reset_during_copies(dut):
    """Reset with a run of copies holding 64 reads, with accesses on every port at release."""
    env = await start(dut, read_latency=16, write_latency=8)
    log = PortLog(env)
    rand = rng("reset_during_copies")
    jobs = await _copy_load(env, rand, latency=1200)
    await _fill_read_window(env, log, jobs, 16)
    dut._log.info("reset with %d copy reads outstanding", log.outstanding_reads())
    await assert_reset(env, log)
    await release_with_accesses(env, log, "reset during copies")

    # Load and run again from a clean state with new data
    await env.setup_rings()
    for index, (_, image, source, dest) in enumerate(jobs):
        env.write_host(source.addr, fill(rand, source.size))
        env.write_host(dest.addr, bytes(dest.size))
        handle = await env.load(image)
        env.soft(handle == index, f"load {index} after reset got handle {handle}")
    await env.submit(*[run(index, env.next_cookie()) for index in range(len(jobs))])
    await env.collect(len(jobs), limit=100_000)
    for _, _, source, dest in jobs:
        await expect_bytes(env, dest.addr, dest.size, "copies after reset")
    await wait_cq_settled(env)
    await expect_counters(env, {index: env.model.counter(index) for index in range(4)}, "after reset")
    env.finish()


@top_test(cycles=100_000)
async def reset_first_cycle_write(dut):
    """A register write held from the first cycle after reset, alone and then with a read."""
    env = await start(dut, read_latency=16, write_latency=8)
    log = PortLog(env)
    await assert_reset(env, log)
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    env.model.reset()
    await env.write_reg(D.REG_IRQ_DATA, 0x0BAD_CAFE, 100)
    await ReadyWatch(env).poll()
    value = await env.read_reg(D.REG_IRQ_DATA)
    env.soft(value == 0x0BAD_CAFE, f"IRQ_DATA written alone from the first cycle after reset reads {value:#x}")
    await assert_reset(env, log)
    await release_with_accesses(env, log, "write and read at release", write=True)
    env.finish()
