"""cocotb tests of the operand mover."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge
from cocotbext.axi import AxiBus, AxiRam

from mover_env import (BEAT, FULL_STRB, AxiMemory, CycleLoop, HqWriter, ReadClient,
                       ReduceStandIn, RxdSource, beats_of, random_bytes)

ERR_AXI_READ = 0x20
ERR_AXI_WRITE = 0x21
OPC_COPY = 6

INPUTS = [
    "m_axi_awready", "m_axi_wready", "m_axi_bvalid", "m_axi_bid", "m_axi_bresp", "m_axi_arready",
    "m_axi_rvalid", "m_axi_rid", "m_axi_rdata", "m_axi_rresp", "m_axi_rlast",
    "hq_rd_req_valid", "hq_rd_req_addr", "hq_rd_req_bytes", "hq_rd_ready",
    "hq_wr_req_valid", "hq_wr_req_addr", "hq_wr_req_bytes", "hq_wr_valid", "hq_wr_data",
    "hq_wr_strb", "hq_wr_last", "ldr_rd_req_valid", "ldr_rd_req_addr", "ldr_rd_req_bytes",
    "ldr_rd_ready", "dsp_local_valid", "dsp_local_desc", "rsv_mov_cpl_ready", "rcv_chunk_valid",
    "rcv_chunk_sched", "rcv_chunk_addr", "rcv_chunk_bytes", "rcv_chunk_free_valid",
    "rcv_chunk_free_id", "xp_rxd_valid", "xp_rxd_data", "xp_rxd_last", "xp_rxd_addr",
    "xp_rxd_bytes", "xp_rxd_sched", "xp_rxd_owner", "xp_rxd_id", "xp_rxd_reduce",
    "xp_rxd_chunk", "xp_rxd_format", "xp_rxd_operator", "xp_rxd_saturate", "red_out_valid",
    "red_out_data", "red_out_user", "abt_aborting",
]


async def start(dut):
    """Clock, idle inputs and reset; the engine is ready after release. Return the cycle loop."""
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    dut.rst_n.value = 0
    dut.engine_ready.value = 0
    for name in INPUTS:
        getattr(dut, name).value = 0
    await ClockCycles(dut.clk, 5)
    dut.rst_n.value = 1
    await ClockCycles(dut.clk, 3)
    dut.engine_ready.value = 1
    await ClockCycles(dut.clk, 2)
    return CycleLoop(dut)


def fill(mem, seed, lo, hi):
    mem.write(lo, random_bytes(seed, hi - lo))


# Every case ends within about 11 us of simulated time, so a case that hangs
# fails at this limit instead of running until the wall-clock limit.
WATCHDOG_US = 60

def random_read(rng, lo, hi):
    """An aligned read of 1..2048 bytes inside one 2 KB block of [lo, hi)."""
    block = rng.randrange(lo, hi, 2048)
    first = rng.randrange(0, 16)
    nbytes = rng.randint(1, (16 - first) * BEAT)
    return block + first * BEAT, nbytes


class Monitor:
    """Records mov_abort, mov_cpl and the busy vector."""

    def __init__(self, dut):
        self.dut = dut
        self.aborts = []
        self.cpls = []
        dut.rsv_mov_cpl_ready.value = 1

    def step(self):
        d = self.dut
        if int(d.mov_abort_valid.value):
            self.aborts.append((int(d.mov_abort_sched.value), int(d.mov_abort_error.value)))
        if int(d.mov_cpl_valid.value) and int(d.rsv_mov_cpl_ready.value):
            self.cpls.append((int(d.mov_cpl_sched.value), int(d.mov_cpl_vertex.value)))


def copy_desc(sched, vertex, length, src, dst):
    return (sched | (vertex << 6) | (OPC_COPY << 21) | (length << 104) | (src << 136)
            | (dst << 200))


async def issue_copy(loop, dut, sched, vertex, length, src, dst):
    dut.dsp_local_desc.value = copy_desc(sched, vertex, length, src, dst)
    dut.dsp_local_valid.value = 1
    await loop.wait(lambda: int(dut.mov_dsp_ready.value), 1000, "copy descriptor taken")
    dut.dsp_local_valid.value = 0


async def drain(loop, dut, mem, limit=4000):
    await loop.wait(lambda: int(dut.mov_busy.value) == 0 and not mem.reads
                    and not mem.b_pending and not mem.aw_queue, limit, "idle")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def stream_reads_interleaved(dut):
    """hq and ldr stream reads at once against out-of-order, interleaved R."""
    loop = await start(dut)
    mem = AxiMemory(dut, read_latency=30, jitter=40, ar_ready=0.8, seed=11)
    fill(mem, 1, 0, 1 << 20)
    hq = ReadClient(dut, "hq", ready_p=0.7, seed=12)
    ldr = ReadClient(dut, "ldr", ready_p=0.9, seed=13)
    rng = random.Random(14)
    for _ in range(150):
        hq.request(*random_read(rng, 0, 1 << 19))
        ldr.request(*random_read(rng, 1 << 19, 1 << 20))
    loop.start(mem.step)
    loop.start(hq.step)
    loop.start(ldr.step)
    await loop.wait(lambda: len(hq.beats) == hq.expected_beats()
                    and len(ldr.beats) == ldr.expected_beats(), 8000, "stream beats")
    await loop.cycles(20)
    problems = mem.errors + hq.check(mem.mem) + ldr.check(mem.mem)
    dut._log.info("hq %d beats, ldr %d beats, %d problems", len(hq.beats), len(ldr.beats),
                  len(problems))
    assert not problems, problems[:5]


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def read_clients_take_turns(dut):
    """Streaming clients that always have a read waiting are granted in turn."""
    loop = await start(dut)
    mem = AxiMemory(dut, read_latency=20, seed=41)
    fill(mem, 4, 0, 1 << 16)
    hq = ReadClient(dut, "hq", seed=42)
    ldr = ReadClient(dut, "ldr", seed=43)
    rng = random.Random(44)
    for _ in range(40):
        hq.request(*random_read(rng, 0, 1 << 15))
        ldr.request(*random_read(rng, 1 << 15, 1 << 16))
    passed = {"hq": 0, "ldr": 0}
    worst = {"hq": 0, "ldr": 0}

    handles = {p: (getattr(dut, f"{p}_rd_req_valid"), getattr(dut, f"mov_{p}_rd_req_ready"))
               for p in passed}

    # count the grants that go ahead of a waiting client
    def watch():
        valid = {p: int(handles[p][0].value) for p in passed}
        taken = {p: valid[p] and int(handles[p][1].value) for p in passed}
        for p in passed:
            if taken[p]:
                passed[p] = 0
            elif valid[p] and any(taken.values()):
                passed[p] += 1
                worst[p] = max(worst[p], passed[p])

    loop.start(mem.step)
    loop.start(hq.step)
    loop.start(ldr.step)
    loop.start(watch)
    await loop.wait(lambda: len(hq.beats) == hq.expected_beats()
                    and len(ldr.beats) == ldr.expected_beats(), 4000, "stream beats")
    problems = mem.errors + hq.check(mem.mem) + ldr.check(mem.mem)
    assert not problems, problems[:5]
    dut._log.info("most grants ahead of a waiting client: hq %d, ldr %d", worst["hq"], worst["ldr"])
    # Four read clients take turns, so a waiting read is passed at most once by each other client.
    assert max(worst.values()) <= 3, worst


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def reads_in_flight_64(dut):
    """The mover keeps exactly 64 reads in flight and never reuses a busy chunk."""
    loop = await start(dut)
    mem = AxiMemory(dut, read_latency=300, reorder=True, interleave=True, seed=21)
    fill(mem, 2, 0, 1 << 19)
    ldr = ReadClient(dut, "ldr", seed=22)
    for i in range(160):
        ldr.request((i * 2048) % (1 << 19), 2048)
    loop.start(mem.step)
    loop.start(ldr.step)
    await loop.wait(lambda: len(ldr.beats) == ldr.expected_beats(), 16000, "beats")
    problems = mem.errors + ldr.check(mem.mem)
    dut._log.info("most reads in flight %d", mem.max_reads)
    assert mem.max_reads == 64, mem.max_reads
    assert not problems, problems[:5]


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def read_rate_640(dut):
    """Streaming read rate with 640 cycles of memory latency and 2 KB reads."""
    loop = await start(dut)
    mem = AxiMemory(dut, read_latency=640, reorder=False, interleave=False, seed=31)
    fill(mem, 3, 0, 1 << 19)
    ldr = ReadClient(dut, "ldr", seed=32)
    count = 256
    for i in range(count):
        ldr.request((i * 2048) % (1 << 19), 2048)
    loop.start(mem.step)
    loop.start(ldr.step)
    await loop.wait(lambda: len(ldr.beats) >= 1, 5000, "first beat")
    first = mem.cycle
    await loop.wait(lambda: len(ldr.beats) == ldr.expected_beats(), 16000, "beats")
    cycles = mem.cycle - first
    rate = (len(ldr.beats) - 1) / cycles
    dut._log.info("streaming read rate %.3f beats per cycle (%d beats in %d cycles, %d in flight)",
                  rate, len(ldr.beats), cycles, mem.max_reads)
    problems = mem.errors + ldr.check(mem.mem)
    assert not problems, problems[:5]
    # 64 reads of 16 beats cover 1,024 beats per 640-cycle round trip.
    assert rate >= 0.9, rate


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def hq_write_bursts(dut):
    """hq write bursts with strobes, B out of order, done pulses in order."""
    loop = await start(dut)
    mem = AxiMemory(dut, write_latency=40, jitter=60, w_ready=0.6, aw_ready=0.7, seed=41)
    loop.start(mem.step)
    hq = HqWriter(dut, gap_p=0.3, seed=42)
    mon = Monitor(dut)
    loop.start(mon.step)
    rng = random.Random(43)
    image = bytearray(1 << 16)
    bad = (0x8000, 0x8800)
    mem.write_errors.append(bad)
    expect_err = []
    for _ in range(80):
        block = rng.randrange(0, 1 << 16, 2048)
        first = rng.randrange(16)
        n = rng.randint(1, 16 - first)
        addr = block + first * BEAT
        beats = []
        for j in range(n):
            data = rng.getrandbits(1024)
            strb = rng.choice([FULL_STRB, rng.getrandbits(128), 0xF])
            beats.append((data, strb))
            if not (bad[0] <= addr + j * BEAT < bad[1]):
                raw = data.to_bytes(BEAT, "little")
                for k in range(BEAT):
                    if (strb >> k) & 1:
                        image[addr + j * BEAT + k] = raw[k]
        expect_err.append(int(bad[0] <= addr < bad[1]))
        hq.write(addr, beats)
    loop.start(hq.step)
    await loop.wait(lambda: len(hq.done) == len(hq.writes), 4000, "hq done")
    await loop.cycles(20)
    assert not mem.errors, mem.errors[:5]
    assert hq.done == expect_err, (hq.done, expect_err)
    assert not mon.aborts, f"hq write errors reported as schedule aborts {mon.aborts}"
    for lo in range(0, 1 << 16, BEAT):
        if bad[0] <= lo < bad[1]:
            continue
        assert mem.mem[lo:lo + BEAT] == image[lo:lo + BEAT], f"memory differs at 0x{lo:x}"
    dut._log.info("%d hq writes checked, most writes open %d", len(hq.writes), mem.max_writes)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def local_copies(dut):
    """Copies of several lengths and alignments, split at 2 KB on both sides."""
    loop = await start(dut)
    mem = AxiMemory(dut, read_latency=40, write_latency=20, jitter=30, w_ready=0.7, seed=51)
    fill(mem, 5, 0, 1 << 18)
    loop.start(mem.step)
    mon = Monitor(dut)
    loop.start(mon.step)
    cases = [(128, 0x0000, 0x40000), (2048, 0x0800, 0x41000), (2048, 0x0880, 0x42100),
             (5000, 0x1180, 0x43700), (100, 0x2000, 0x44000), (12345, 0x3380, 0x48080),
             (4096, 0x7F80, 0x4C000), (1, 0x9000, 0x4D000), (20000, 0xA080, 0x50F80)]
    for vertex, (length, src, dst) in enumerate(cases):
        before = bytes(mem.mem[dst - 256:dst + length + 256])
        await issue_copy(loop, dut, 7, vertex, length, src, dst)
        await loop.wait(lambda: len(mon.cpls) == vertex + 1, 2000, "copy completion")
        want = before[:256] + bytes(mem.mem[src:src + length]) + before[256 + length:]
        got = bytes(mem.mem[dst - 256:dst + length + 256])
        assert got == want, f"copy {vertex} of {length} bytes 0x{src:x} -> 0x{dst:x} wrong"
        assert mon.cpls[-1] == (7, vertex), mon.cpls[-1]
        dut._log.info("copy %d: %d bytes 0x%x -> 0x%x checked", vertex, length, src, dst)
    await drain(loop, dut, mem)
    assert not mem.errors, mem.errors[:5]
    assert not mon.aborts, mon.aborts


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def copy_read_slverr(dut):
    """SLVERR on a copy read aborts the schedule and ends the copy without completion."""
    loop = await start(dut)
    mem = AxiMemory(dut, read_latency=60, write_latency=20, jitter=20, seed=61)
    fill(mem, 6, 0, 1 << 18)
    mem.read_errors.append((0x2800, 0x2900))
    loop.start(mem.step)
    mon = Monitor(dut)
    loop.start(mon.step)
    await issue_copy(loop, dut, 9, 3, 16384, 0x1000, 0x30000)
    await loop.wait(lambda: len(mon.aborts) > 0, 1000, "abort")
    assert mon.aborts[0] == (9, ERR_AXI_READ), mon.aborts
    assert int(dut.mov_busy.value) >> 9 & 1, "schedule 9 not busy during its copy"
    dut.abt_aborting.value = 1 << 9
    await loop.wait(lambda: int(dut.mov_busy.value) == 0 and int(dut.mov_dsp_ready.value),
                    1000, "copy drain")
    dut.abt_aborting.value = 0
    await loop.cycles(10)
    assert not mon.cpls, mon.cpls
    assert not mem.aw_queue and not mem.errors, mem.errors[:5]
    # the failing piece is never written
    assert mem.mem[0x31800:0x31900] != mem.mem[0x2800:0x2900]
    # a later copy still runs
    await issue_copy(loop, dut, 10, 4, 3000, 0x8000, 0x38000)
    await loop.wait(lambda: len(mon.cpls) == 1, 1000, "second copy")
    assert mem.mem[0x38000:0x38000 + 3000] == mem.mem[0x8000:0x8000 + 3000]
    dut._log.info("aborts %s, copy after the error completed", mon.aborts)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def receive_plain_backpressure(dut):
    """Plain responses become one write burst each under W back-pressure."""
    loop = await start(dut)
    mem = AxiMemory(dut, write_latency=30, jitter=50, w_ready=0.4, aw_ready=0.5, seed=71)
    loop.start(mem.step)
    rxd = RxdSource(dut, gap_p=0.3, seed=72)
    rng = random.Random(73)
    image = bytearray(mem.mem[:1 << 18])
    expect = []
    for i in range(120):
        block = rng.randrange(0, 1 << 18, 2048)
        first = rng.randrange(16)
        nbytes = rng.randint(1, (16 - first) * BEAT)
        addr = block + first * BEAT
        data = bytes(rng.getrandbits(8) for _ in range(nbytes))
        rxd.response(addr, data, sched=i % 64, owner=i & 1, ident=i)
        image[addr:addr + nbytes] = data
        expect.append((i & 1, i, 0))
    loop.start(rxd.step)
    await loop.wait(lambda: len(rxd.wdone) == len(expect), 8000, "wdone")
    await loop.cycles(10)
    assert not mem.errors, mem.errors[:5]
    assert sorted(rxd.wdone, key=lambda x: x[1]) == expect
    assert mem.mem[:1 << 18] == image, "receive data in memory differs"
    assert mem.aw_count == len(expect), mem.aw_count
    await drain(loop, dut, mem)
    dut._log.info("%d plain responses written, most writes open %d", len(expect),
                  mem.max_writes)


async def reserve(loop, dut, sched, addr, nbytes):
    dut.rcv_chunk_valid.value = 1
    dut.rcv_chunk_sched.value = sched
    dut.rcv_chunk_addr.value = addr
    dut.rcv_chunk_bytes.value = nbytes
    await loop.wait(lambda: int(dut.mov_chunk_ready.value), 1000, "chunk reserved")
    chunk = int(dut.mov_chunk_id.value)
    dut.rcv_chunk_valid.value = 0
    return chunk


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def receive_reduce_reverse(dut):
    """Two reduce receives with responses in reverse piece order, gated by arrival."""
    loop = await start(dut)
    mem = AxiMemory(dut, read_latency=200, jitter=100, write_latency=20, w_ready=0.8, seed=81)
    fill(mem, 8, 0, 1 << 18)
    loop.start(mem.step)
    red = ReduceStandIn(dut, latency=7)
    loop.start(red.step)
    rxd = RxdSource(dut, gap_p=0.1, seed=82)
    rng = random.Random(83)
    pieces = []
    for i in range(12):
        nbytes = rng.choice([2048, 1024, 128, 700, 2048, 1536])
        operand = 0x10000 + i * 2048
        result = 0x20000 + i * 2048
        chunk = await reserve(loop, dut, 5 + (i & 1), operand, nbytes)
        pieces.append((operand, result, nbytes, chunk))
    # a chunk reserved and never used is freed by the receive engine
    spare = await reserve(loop, dut, 5, 0x30000, 2048)
    dut.rcv_chunk_free_valid.value = 1
    dut.rcv_chunk_free_id.value = spare
    await RisingEdge(dut.clk)
    dut.rcv_chunk_free_valid.value = 0
    expect = {}
    for i, (operand, result, nbytes, chunk) in reversed(list(enumerate(pieces))):
        data = bytes(rng.getrandbits(8) for _ in range(nbytes))
        rxd.response(result, data, sched=5 + (i & 1), owner=0, ident=i, reduce=1, chunk=chunk)
        for j in range(beats_of(nbytes)):
            a = int.from_bytes(mem.mem[operand + j * BEAT:operand + (j + 1) * BEAT], "little")
            b = int.from_bytes(data[j * BEAT:(j + 1) * BEAT].ljust(BEAT, b"\0"), "little")
            s = ReduceStandIn.combine(a, b).to_bytes(BEAT, "little")
            keep = min(BEAT, nbytes - j * BEAT)
            expect[result + j * BEAT] = s[:keep]
    loop.start(rxd.step)
    await loop.wait(lambda: len(rxd.wdone) == len(pieces), 4000, "wdone")
    await drain(loop, dut, mem)
    assert not mem.errors, mem.errors[:5]
    assert sorted(rxd.wdone, key=lambda x: x[1]) == [(0, i, 0) for i in range(len(pieces))]
    for addr, want in expect.items():
        assert bytes(mem.mem[addr:addr + len(want)]) == want, f"reduced beat at 0x{addr:x} wrong"
    dut._log.info("%d reduce pieces checked beat by beat", len(pieces))


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def axiram_stream_and_write(dut):
    """Stream reads and hq writes against the cocotbext-axi AxiRam."""
    loop = await start(dut)
    ram = AxiRam(AxiBus.from_prefix(dut, "m_axi"), dut.clk, dut.rst_n, reset_active_level=False,
                 size=1 << 20)
    rng = random.Random(91)
    ram.write(0, bytes(rng.getrandbits(8) for _ in range(1 << 18)))
    image = bytes(ram.read(0, 1 << 18))
    hq = ReadClient(dut, "hq", ready_p=0.8, seed=92)
    ldr = ReadClient(dut, "ldr", seed=93)
    for _ in range(40):
        hq.request(*random_read(rng, 0, 1 << 17))
        ldr.request(*random_read(rng, 1 << 17, 1 << 18))
    writer = HqWriter(dut, seed=94)
    for i in range(10):
        writer.write(0x80000 + i * 2048, [(rng.getrandbits(1024), FULL_STRB) for _ in range(4)])
    loop.start(hq.step)
    loop.start(ldr.step)
    loop.start(writer.step)
    await loop.wait(lambda: len(hq.beats) == hq.expected_beats()
                    and len(ldr.beats) == ldr.expected_beats()
                    and len(writer.done) == 10, 4000, "AxiRam traffic")
    problems = hq.check(image) + ldr.check(image)
    assert not problems, problems[:5]
    assert writer.done == [0] * 10
    for i, (addr, beats) in enumerate(writer.writes):
        for j, (data, _) in enumerate(beats):
            assert ram.read(addr + j * BEAT, BEAT) == data.to_bytes(BEAT, "little")
    dut._log.info("AxiRam: %d read beats and %d writes checked",
                  len(hq.beats) + len(ldr.beats), len(writer.done))


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def receive_abort_and_operand_error(dut):
    """An aborting schedule's response is written with no strobes, and an SLVERR on a
    reduce operand read aborts its schedule and leaves the rest of the piece unwritten."""
    loop = await start(dut)
    mem = AxiMemory(dut, read_latency=150, jitter=0, write_latency=20, seed=101)
    fill(mem, 10, 0, 1 << 18)
    loop.start(mem.step)
    mon = Monitor(dut)
    loop.start(mon.step)
    red = ReduceStandIn(dut, latency=5)
    loop.start(red.step)
    rxd = RxdSource(dut, seed=102)
    rng = random.Random(103)
    operand, result = 0x10000, 0x20000
    mem.read_errors.append((operand + 5 * BEAT, operand + 6 * BEAT))
    chunk = await reserve(loop, dut, 4, operand, 2048)
    await loop.cycles(2)
    assert int(dut.mov_busy.value) >> 4 & 1, "schedule 4 not busy with a reserved chunk"
    dut.abt_aborting.value = 1 << 3
    plain = bytes(rng.getrandbits(8) for _ in range(640))
    rxd.response(0x30000, plain, sched=3, owner=1, ident=77)
    data = bytes(rng.getrandbits(8) for _ in range(2048))
    rxd.response(result, data, sched=4, owner=0, ident=5, reduce=1, chunk=chunk)
    before = bytes(mem.mem[:1 << 18])
    loop.start(rxd.step)
    await loop.wait(lambda: len(rxd.wdone) == 2, 2000, "wdone")
    await drain(loop, dut, mem)
    dut.abt_aborting.value = 0
    assert sorted(rxd.wdone) == [(0, 5, 1), (1, 77, 1)], rxd.wdone
    assert mon.aborts == [(4, ERR_AXI_READ)], mon.aborts
    assert mem.aw_count == 2, mem.aw_count
    assert mem.mem[0x30000:0x30000 + 640] == before[0x30000:0x30000 + 640]
    for j in range(16):
        got = bytes(mem.mem[result + j * BEAT:result + (j + 1) * BEAT])
        old = before[result + j * BEAT:result + (j + 1) * BEAT]
        a = int.from_bytes(before[operand + j * BEAT:operand + (j + 1) * BEAT], "little")
        b = int.from_bytes(data[j * BEAT:(j + 1) * BEAT], "little")
        good = ReduceStandIn.combine(a, b).to_bytes(BEAT, "little")
        if j < 5:
            assert got in (old, good), f"beat {j} neither reduced nor untouched"
        else:
            assert got == old, f"beat {j} after the read error was written"
    assert not mem.errors, mem.errors[:5]
    dut._log.info("aborting response and operand SLVERR handled, aborts %s", mon.aborts)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def writes_in_flight_64(dut):
    """Receive writes fill all 64 write tags and B returns in any order."""
    loop = await start(dut)
    mem = AxiMemory(dut, write_latency=400, jitter=50, seed=111)
    loop.start(mem.step)
    rxd = RxdSource(dut, seed=112)
    rng = random.Random(113)
    image = bytearray(mem.mem[:1 << 18])
    for i in range(200):
        addr = i * 1024
        data = bytes(rng.getrandbits(8) for _ in range(256))
        rxd.response(addr, data, sched=1, ident=i)
        image[addr:addr + 256] = data
    loop.start(rxd.step)
    await loop.wait(lambda: len(rxd.wdone) == 200, 8000, "wdone")
    await drain(loop, dut, mem)
    assert mem.max_writes == 64, mem.max_writes
    assert mem.mem[:1 << 18] == image
    assert sorted(x[1] for x in rxd.wdone) == list(range(200))
    dut._log.info("most writes in flight %d", mem.max_writes)


OUTPUTS_VALID = ["m_axi_arvalid", "m_axi_awvalid", "m_axi_wvalid", "mov_hq_rd_valid",
                 "mov_ldr_rd_valid", "mov_cpl_valid", "mov_wdone_valid", "mov_hq_wr_done_valid",
                 "mov_abort_valid", "mov_red_valid"]
READIES = ["mov_hq_rd_req_ready", "mov_ldr_rd_req_ready", "mov_hq_wr_req_ready", "mov_dsp_ready",
           "mov_chunk_ready", "mov_rxd_ready", "m_axi_rready", "m_axi_bready"]


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def reset_mid_traffic(dut):
    """Reset with reads, copies and receive writes in flight, then a read in the first
    cycle after the engine is ready again."""
    loop = await start(dut)
    mem = AxiMemory(dut, read_latency=100, write_latency=50, seed=121)
    fill(mem, 12, 0, 1 << 18)
    loop.start(mem.step)
    ldr = ReadClient(dut, "ldr", seed=122)
    for i in range(100):
        ldr.request(i * 2048, 2048)
    rxd = RxdSource(dut, seed=123)
    for i in range(50):
        rxd.response(0x30000 + i * 2048, bytes(2048), sched=2, ident=i)
    loop.start(ldr.step, rxd.step)
    dut.dsp_local_desc.value = copy_desc(1, 1, 30000, 0x8000, 0x20000)
    dut.dsp_local_valid.value = 1
    await loop.cycles(150)
    loop.stop()
    dut.rst_n.value = 0
    dut.engine_ready.value = 0
    for name in INPUTS:
        getattr(dut, name).value = 0
    await loop.cycles(1)
    for _ in range(4):
        await RisingEdge(dut.clk)
        for name in OUTPUTS_VALID + READIES:
            assert int(getattr(dut, name).value) == 0, f"{name} high in reset"
    dut.rst_n.value = 1
    mem2 = AxiMemory(dut, read_latency=30, seed=124)
    mem2.mem[:] = mem.mem
    ldr2 = ReadClient(dut, "ldr", seed=125)
    ldr2.request(0x4000, 2048)
    # requests waiting while the engine clears are not taken
    dut.ldr_rd_req_valid.value = 1
    dut.ldr_rd_req_addr.value = 0x4000
    dut.ldr_rd_req_bytes.value = 2048
    dut.xp_rxd_valid.value = 1
    dut.xp_rxd_bytes.value = 128
    dut.xp_rxd_last.value = 1
    for _ in range(6):
        await RisingEdge(dut.clk)
        for name in READIES:
            assert int(getattr(dut, name).value) == 0, f"{name} high before engine ready"
        assert int(dut.mov_busy.value) == 0
    loop.start(mem2.step)
    loop.start(ldr2.step)
    dut.engine_ready.value = 1

    # drop the waiting beat once it is taken
    taken = []

    def finish_rxd():
        if not taken and int(dut.mov_rxd_ready.value):
            dut.xp_rxd_valid.value = 0
            taken.append(True)

    loop.start(finish_rxd)
    await loop.wait(lambda: len(ldr2.beats) == 16, 2000, "read after reset")
    problems = mem2.errors + ldr2.check(mem2.mem)
    assert not problems, problems[:5]
    await drain(loop, dut, mem2)
    assert mem2.aw_count == 1, mem2.aw_count
    dut._log.info("read and receive write after reset checked")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def stream_read_errors(dut):
    """SLVERR on hq and ldr reads comes back on every beat of the request only."""
    loop = await start(dut)
    mem = AxiMemory(dut, read_latency=40, jitter=40, seed=131)
    fill(mem, 13, 0, 1 << 18)
    bad = [(0x3000, 0x3080), (0x20800, 0x21000)]
    mem.read_errors.extend(bad)
    loop.start(mem.step)
    mon = Monitor(dut)
    loop.start(mon.step)
    hq = ReadClient(dut, "hq", ready_p=0.8, seed=132)
    ldr = ReadClient(dut, "ldr", seed=133)
    for i in range(24):
        hq.request(0x2000 + i * 256, 256 if i % 3 else 2048 - (i * 256) % 2048)
        ldr.request(0x20000 + i * 1024, 1024)
    loop.start(hq.step)
    loop.start(ldr.step)
    await loop.wait(lambda: len(hq.beats) == hq.expected_beats()
                    and len(ldr.beats) == ldr.expected_beats(), 4000, "beats")
    problems = mem.errors + hq.check(mem.mem, bad) + ldr.check(mem.mem, bad)
    assert not problems, problems[:5]
    assert not mon.aborts, mon.aborts
    flagged = sum(e for _, _, e in hq.beats + ldr.beats)
    assert flagged > 0
    dut._log.info("%d beats carried the error flag, no schedule abort", flagged)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def chunk_leak_after_errors(dut):
    """Reserved chunks whose operand reads fail and that are freed unused all return,
    so 64 reads still fit in the buffer afterwards."""
    loop = await start(dut)
    mem = AxiMemory(dut, read_latency=80, jitter=40, seed=141)
    fill(mem, 14, 0, 1 << 18)
    mem.read_errors.append((0x10000, 0x18000))
    loop.start(mem.step)
    mon = Monitor(dut)
    loop.start(mon.step)
    for round_ in range(3):
        chunks = [await reserve(loop, dut, 4, 0x10000 + i * 2048, 2048) for i in range(48)]
        for chunk in chunks:
            dut.rcv_chunk_free_valid.value = 1
            dut.rcv_chunk_free_id.value = chunk
            await RisingEdge(dut.clk)
        dut.rcv_chunk_free_valid.value = 0
        await loop.wait(lambda: int(dut.mov_busy.value) == 0, 5000, "chunks freed")
    assert set(mon.aborts) == {(4, ERR_AXI_READ)}, mon.aborts
    mem.max_reads = 0
    mem.read_latency = 300
    ldr = ReadClient(dut, "ldr", seed=142)
    for i in range(96):
        ldr.request(0x20000 + (i % 32) * 2048, 2048)
    loop.start(ldr.step)
    await loop.wait(lambda: len(ldr.beats) == ldr.expected_beats(), 12000, "beats")
    problems = mem.errors + ldr.check(mem.mem)
    assert not problems, problems[:5]
    assert mem.max_reads == 64, mem.max_reads
    dut._log.info("144 reserved chunks failed and freed, then %d reads in flight", mem.max_reads)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def reduce_rate(dut):
    """Reduce responses at one beat per cycle with their operands in place, while an ldr
    stream keeps R busy writing other chunks."""
    loop = await start(dut)
    mem = AxiMemory(dut, read_latency=100, write_latency=100, seed=151)
    fill(mem, 15, 0, 1 << 19)
    loop.start(mem.step)
    red = ReduceStandIn(dut, latency=8)
    loop.start(red.step)
    rxd = RxdSource(dut, seed=152)
    chunks = [await reserve(loop, dut, 6, i * 2048, 2048) for i in range(32)]
    await loop.wait(lambda: not mem.reads, 2000, "operand reads")
    rng = random.Random(153)
    expect = {}
    for i, chunk in enumerate(chunks):
        data = bytes(rng.getrandbits(8) for _ in range(2048))
        rxd.response(0x40000 + i * 2048, data, sched=6, ident=i, reduce=1, chunk=chunk)
        for j in range(16):
            a = int.from_bytes(mem.mem[i * 2048 + j * BEAT:i * 2048 + (j + 1) * BEAT], "little")
            b = int.from_bytes(data[j * BEAT:(j + 1) * BEAT], "little")
            expect[0x40000 + i * 2048 + j * BEAT] = ReduceStandIn.combine(a, b)
    ldr = ReadClient(dut, "ldr", seed=154)
    for i in range(200):
        ldr.request(0x10000 + (i % 64) * 2048, 2048)
    w_beats = []

    def count_w():
        if int(dut.m_axi_wvalid.value) and int(dut.m_axi_wready.value):
            w_beats.append(mem.cycle)

    loop.start(count_w)
    loop.start(ldr.step)
    await loop.cycles(150)
    r_before = mem.r_beats
    loop.start(rxd.step)
    await loop.wait(lambda: len(w_beats) == 512, 5000, "result beats")
    cycles = w_beats[-1] - w_beats[0]
    rate = 511 / cycles
    r_rate = (mem.r_beats - r_before) / (mem.cycle - w_beats[0] + 20)
    dut._log.info("reduce write rate %.3f beats per cycle over 64 KB, R at %.2f beats per cycle "
                  "meanwhile", rate, r_rate)
    await loop.wait(lambda: len(rxd.wdone) == 32, 5000, "wdone")
    await loop.wait(lambda: len(ldr.beats) == ldr.expected_beats(), 12000, "ldr beats")
    assert all(e == 0 for _, _, e in rxd.wdone)
    for addr, want in expect.items():
        assert int.from_bytes(mem.mem[addr:addr + BEAT], "little") == want, hex(addr)
    problems = mem.errors + ldr.check(mem.mem)
    assert not problems, problems[:5]
    assert rate >= 0.9, rate


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def write_tags_reused(dut):
    """All 64 write tags out, then B frees one tag a cycle while waiting bursts take the
    freed tags, with tags returned and taken in the same cycles."""
    loop = await start(dut)
    mem = AxiMemory(dut, write_latency=200, jitter=0, reorder=False, seed=161)
    rxd = RxdSource(dut, seed=162)
    hq = HqWriter(dut, seed=163)
    rng = random.Random(164)
    image = bytearray(mem.mem[:1 << 19])
    for i in range(160):
        addr = i * 1024
        data = bytes(rng.getrandbits(8) for _ in range(rng.choice((BEAT, 3 * BEAT))))
        rxd.response(addr, data, sched=2, ident=i)
        image[addr:addr + len(data)] = data
    for i in range(40):
        addr = 0x30000 + i * 2048
        beat = rng.getrandbits(8 * BEAT)
        hq.write(addr, [(beat, FULL_STRB)])
        image[addr:addr + BEAT] = beat.to_bytes(BEAT, "little")

    # AW and B handshakes, sampled as the memory model samples them
    open_ids = set()
    returned_at = {}
    reuse_gaps = []
    both = []
    problems = []

    def watch():
        b_fire = mem.bvalid.value and int(dut.m_axi_bready.value)
        aw_fire = mem.awready.value and int(dut.m_axi_awvalid.value)
        if b_fire:
            bid = mem.bid.value
            open_ids.discard(bid)
            returned_at[bid] = mem.cycle
        if aw_fire:
            awid = int(dut.m_axi_awid.value)
            if awid in open_ids:
                problems.append(f"AWID {awid} reused while open at cycle {mem.cycle}")
            open_ids.add(awid)
            if awid in returned_at:
                reuse_gaps.append(mem.cycle - returned_at[awid])
        if b_fire and aw_fire:
            both.append(mem.cycle)

    loop.start(watch)
    loop.start(mem.step)
    loop.start(rxd.step)
    loop.start(hq.step)
    await loop.wait(lambda: len(rxd.wdone) == 160 and len(hq.done) == 40, 12000, "write done")
    await drain(loop, dut, mem)
    dut._log.info("most writes open %d, %d cycles with a B and an AW, tag reused %d to %d "
                  "cycles after its B", mem.max_writes, len(both), min(reuse_gaps),
                  max(reuse_gaps))
    assert not problems, problems[:5]
    assert not mem.errors, mem.errors[:5]
    assert mem.max_writes == 64, mem.max_writes
    assert len(both) >= 32, len(both)
    assert min(reuse_gaps) <= 6, min(reuse_gaps)
    assert sorted(x[1] for x in rxd.wdone) == list(range(160))
    assert all(e == 0 for _, _, e in rxd.wdone)
    assert hq.done == [0] * 40
    assert mem.mem[:1 << 19] == image, "written data differs"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def read_latency_backpressure(dut):
    """Buffer reads under client back-pressure: hq and ldr streams with random ready beside
    reduce reads whose result writes are held back, then an ldr stream held off with its
    chunks complete delivers one beat per cycle once its ready rises."""
    loop = await start(dut)
    mem = AxiMemory(dut, read_latency=40, write_latency=30, w_ready=0.3, seed=171)
    fill(mem, 17, 0, 1 << 19)
    loop.start(mem.step)
    red = ReduceStandIn(dut, latency=8)
    loop.start(red.step)

    # reduce operands first, so that their chunks are in place
    chunks = [await reserve(loop, dut, 6, 0x60000 + i * 2048, 2048) for i in range(8)]
    hq = ReadClient(dut, "hq", ready_p=0.3, seed=172)
    ldr = ReadClient(dut, "ldr", ready_p=0.6, seed=173)
    rng = random.Random(174)
    for _ in range(24):
        hq.request(*random_read(rng, 0, 1 << 18))
        ldr.request(*random_read(rng, 1 << 18, 1 << 19))
    rxd = RxdSource(dut, seed=175)
    expect = {}
    for i, chunk in enumerate(chunks):
        data = bytes(rng.getrandbits(8) for _ in range(2048))
        dst = 0x80000 + i * 2048
        rxd.response(dst, data, sched=6, ident=i, reduce=1, chunk=chunk)
        for j in range(16):
            src = 0x60000 + i * 2048 + j * BEAT
            a = int.from_bytes(mem.mem[src:src + BEAT], "little")
            b = int.from_bytes(data[j * BEAT:(j + 1) * BEAT], "little")
            expect[dst + j * BEAT] = ReduceStandIn.combine(a, b)
    # host queue writes beside the reduce results, so both take write tags
    writer = HqWriter(dut, gap_p=0.2, seed=176)
    written = {}
    for i in range(24):
        addr = 0x90000 + i * 2048
        beats = [(rng.getrandbits(8 * BEAT), FULL_STRB) for _ in range(rng.randint(1, 4))]
        writer.write(addr, beats)
        for j, (data, _) in enumerate(beats):
            written[addr + j * BEAT] = data
    image = bytes(mem.mem[:1 << 19])
    loop.start(hq.step, ldr.step, rxd.step, writer.step)
    await loop.wait(lambda: hq.done() and ldr.done() and len(rxd.wdone) == 8
                    and len(writer.done) == 24, 12000, "streams, reduce results and writes")
    problems = mem.errors + hq.check(image) + ldr.check(image)
    assert not problems, problems[:5]
    assert writer.done == [0] * 24
    for addr, want in written.items():
        assert int.from_bytes(mem.mem[addr:addr + BEAT], "little") == want, hex(addr)
    assert all(e == 0 for _, _, e in rxd.wdone)
    for addr, want in expect.items():
        assert int.from_bytes(mem.mem[addr:addr + BEAT], "little") == want, hex(addr)
    dut._log.info("hq, ldr and 8 reduce pieces correct under back-pressure")

    # hold ldr off until its chunks are complete, then take one beat a cycle
    ldr.ready_p = 0.0
    start_beats = len(ldr.beats)
    for i in range(16):
        ldr.request(0x40000 + i * 2048, 2048)
    await loop.wait(lambda: ldr.sent == len(ldr.requests) and not mem.reads, 2000,
                    "ldr chunks complete")
    await loop.cycles(50)
    held = len(ldr.beats) - start_beats
    stamps = []
    seen = [len(ldr.beats)]

    def watch():
        while seen[0] < len(ldr.beats):
            stamps.append(mem.cycle)
            seen[0] += 1

    loop.start(watch)
    ldr.ready_p = 1.0
    await loop.wait(lambda: ldr.done(), 2000, "held ldr beats")
    rate = (len(stamps) - 1) / (stamps[-1] - stamps[0])
    dut._log.info("ldr rate after release %.3f beats per cycle (%d beats)", rate, len(stamps))
    problems = ldr.check(mem.mem)
    assert not problems, problems[:5]
    assert held == 0, held
    assert len(stamps) == 256, len(stamps)
    assert rate >= 0.95, rate
