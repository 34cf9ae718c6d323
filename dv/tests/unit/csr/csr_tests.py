"""Register block tests: reset values, access types, strobes, tables, counters."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge
from cocotbext.axi import AxiLiteBus, AxiLiteMaster

from mdo_defs import D

# Reset value and read-back mask of every read-write register
RW_REGISTERS = {
    D.REG_CONTROL: 0x1,
    D.REG_INCARNATION: 0xF,
    D.REG_SQ_BASE_LO: 0xFFFFF000,
    D.REG_SQ_BASE_HI: 0xFFFFFFFF,
    D.REG_SQ_SIZE: 0xF,
    D.REG_SQ_TAIL: 0xFFFF,
    D.REG_CQ_BASE_LO: 0xFFFFF000,
    D.REG_CQ_BASE_HI: 0xFFFFFFFF,
    D.REG_CQ_SIZE: 0xF,
    D.REG_CQ_HEAD: 0xFFFF,
    D.REG_IRQ_ADDR_LO: 0xFFFFFFFC,
    D.REG_IRQ_ADDR_HI: 0xFFFFFFFF,
    D.REG_IRQ_DATA: 0xFFFFFFFF,
    D.REG_IRQ_CTRL: 0xFF01,
    D.REG_IRQ_TIMER: 0xFFFFFF,
    D.REG_CTL_CREDITS: 0x1FF,
    D.REG_BULK_CREDITS: 0x1FF,
    D.REG_WR_TIMEOUT: 0xFFFFFFFF,
    D.REG_RUN_TIMEOUT: 0xFFFFFFFF,
    D.REG_SCRATCH_BASE_LO: 0xFFFFFF80,
    D.REG_SCRATCH_BASE_HI: 0xFFFFFFFF,
    D.REG_SCRATCH_SLICE: 0xFFFFFF80,
    D.REG_COMM_INDEX: 0x3F,
    D.REG_COMM_SIZE_RANK: 0xFFFFFFFF,
    D.REG_COMM_BASE: 0x80003FFF,
    D.REG_RANKMAP_INDEX: 0x3FFF,
    D.REG_RANKMAP_PEER: 0xFFFF,
    D.REG_COUNTER_SELECT: 0x7,
}

# Read-only registers and the port value they show
RO_REGISTERS = (
    D.REG_ID,
    D.REG_VERSION,
    D.REG_STATUS,
    D.REG_FATAL_CAUSE,
    D.REG_SQ_HEAD,
    D.REG_CQ_TAIL,
    D.REG_COMM_CMD,
    D.REG_RANKMAP_CMD,
    D.REG_COUNTER_LO,
    D.REG_COUNTER_HI,
)

# Outputs that follow a register, as (register, output, shift, width)
OUTPUT_FIELDS = (
    (D.REG_CONTROL, "csr_enable", 0, 1),
    (D.REG_INCARNATION, "csr_incarnation", 0, 4),
    (D.REG_SQ_SIZE, "csr_sq_size", 0, 4),
    (D.REG_SQ_TAIL, "csr_sq_tail", 0, 16),
    (D.REG_CQ_SIZE, "csr_cq_size", 0, 4),
    (D.REG_CQ_HEAD, "csr_cq_head", 0, 16),
    (D.REG_IRQ_DATA, "csr_irq_data", 0, 32),
    (D.REG_IRQ_CTRL, "csr_irq_enable", 0, 1),
    (D.REG_IRQ_CTRL, "csr_irq_count", 8, 8),
    (D.REG_IRQ_TIMER, "csr_irq_timer", 0, 24),
    (D.REG_CTL_CREDITS, "csr_ctl_credits", 0, 9),
    (D.REG_BULK_CREDITS, "csr_bulk_credits", 0, 9),
    (D.REG_WR_TIMEOUT, "csr_wr_timeout", 0, 32),
    (D.REG_RUN_TIMEOUT, "csr_run_timeout", 0, 32),
    (D.REG_SCRATCH_SLICE, "csr_scratch_slice", 0, 32),
)

# 64-bit outputs built from a LO/HI register pair
OUTPUT_PAIRS = (
    (D.REG_SQ_BASE_LO, D.REG_SQ_BASE_HI, "csr_sq_base"),
    (D.REG_CQ_BASE_LO, D.REG_CQ_BASE_HI, "csr_cq_base"),
    (D.REG_IRQ_ADDR_LO, D.REG_IRQ_ADDR_HI, "csr_irq_addr"),
    (D.REG_SCRATCH_BASE_LO, D.REG_SCRATCH_BASE_HI, "csr_scratch_base"),
)


class CsrBench:
    def __init__(self, dut):
        self.dut = dut
        self.counts = [0] * D.COUNTER_COUNT
        self.count_inc = True
        self.inc_seed = random.Random(7)
        self.loader_lookups = False
        self.comm_model = {}
        self.rankmap_model = {}
        self.lookup_errors = []
        self.lookups_checked = 0
        self.use_master = True
        self.hold_comm = None
        self.hold_rank = None
        self.inflight = None

    async def start(self, settle=True):
        """Reset for 4 cycles; return after one more edge, or with `settle` False in the cycle right after release."""
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        dut.rst_n.value = 0
        dut.engine_ready.value = 0
        dut.hq_sq_head.value = 0
        dut.hq_cq_tail.value = 0
        dut.hq_fatal.value = 0
        dut.hq_fatal_cause.value = 0
        dut.xp_idle.value = 1
        dut.ldr_comm_rd_valid.value = 0
        dut.ldr_comm_rd_id.value = 0
        dut.ldr_rankmap_rd_valid.value = 0
        dut.ldr_rankmap_rd_index.value = 0
        dut.cnt_inc.value = 0
        if self.use_master:
            self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst_n, reset_active_level=False)
        await ClockCycles(dut.clk, 4)
        dut.rst_n.value = 1
        if settle:
            await RisingEdge(dut.clk)
        cocotb.start_soon(self._drive_counters())
        cocotb.start_soon(self._drive_lookups())

    async def read(self, addr):
        return int.from_bytes((await self.axil.read(addr, 4)).data, "little")

    async def write(self, addr, value, strobe=0xF):
        if strobe == 0xF:
            await self.axil.write(addr, value.to_bytes(4, "little"))
            return
        # cocotbext-axi derives the strobe from the byte span, so a sparse
        # strobe is sent as one write per byte run
        data = value.to_bytes(4, "little")
        lane = 0
        while lane < 4:
            if strobe >> lane & 1:
                end = lane
                while end < 4 and strobe >> end & 1:
                    end += 1
                await self.axil.write(addr + lane, data[lane:end])
                lane = end
            else:
                lane += 1

    async def _drive_counters(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            word = 0
            if self.count_inc:
                for index in range(D.COUNTER_COUNT):
                    inc = self.inc_seed.choice((0, 0, 1, 2, 3))
                    word |= inc << 2 * index
                    self.counts[index] += inc
            dut.cnt_inc.value = word

    async def _drive_lookups(self):
        """Random loader lookups, each checked one cycle later."""
        dut = self.dut
        rng = random.Random(11)
        comm_pending = None
        rank_pending = None
        while True:
            await FallingEdge(dut.clk)
            if comm_pending is not None:
                self._check_comm(comm_pending)
            if rank_pending is not None:
                self._check_rank(rank_pending)
            comm_pending = rank_pending = None
            if self.hold_comm is not None:
                comm_pending = self.hold_comm
                dut.ldr_comm_rd_valid.value = 1
                dut.ldr_comm_rd_id.value = comm_pending
            elif self.loader_lookups and rng.random() < 0.6:
                comm_pending = rng.randrange(D.COMM_COUNT)
                dut.ldr_comm_rd_valid.value = 1
                dut.ldr_comm_rd_id.value = comm_pending
            else:
                dut.ldr_comm_rd_valid.value = 0
            if self.hold_rank is not None:
                rank_pending = self.hold_rank
                dut.ldr_rankmap_rd_valid.value = 1
                dut.ldr_rankmap_rd_index.value = rank_pending
            elif self.loader_lookups and rng.random() < 0.6:
                keys = list(self.rankmap_model)
                rank_pending = rng.choice(keys) if keys and rng.random() < 0.8 else rng.randrange(D.RANKMAP_COUNT)
                dut.ldr_rankmap_rd_valid.value = 1
                dut.ldr_rankmap_rd_index.value = rank_pending
            else:
                dut.ldr_rankmap_rd_valid.value = 0

    def _check_comm(self, index):
        dut = self.dut
        if index == self.inflight:
            return
        valid, size, rank, base = self.comm_model.get(index, (0, 0, 0, 0))
        got = (
            int(dut.csr_comm_rd_enabled.value),
            int(dut.csr_comm_rd_size.value),
            int(dut.csr_comm_rd_rank.value),
            int(dut.csr_comm_rd_base.value),
        )
        self.lookups_checked += 1
        if got != (valid, size, rank, base):
            self.lookup_errors.append(f"comm {index}: got {got}, expected {(valid, size, rank, base)}")

    def _check_rank(self, index):
        if index not in self.rankmap_model or index == self.inflight:
            return
        got = int(self.dut.csr_rankmap_rd_peer.value)
        self.lookups_checked += 1
        if got != self.rankmap_model[index]:
            self.lookup_errors.append(f"rankmap {index}: got {got:#x}, expected {self.rankmap_model[index]:#x}")


def expected_version(dut):
    variant = int(dut.VARIANT.value) if hasattr(dut, "VARIANT") else 0
    return D.VERSION_VALUE | variant << 16


@cocotb.test(timeout_time=200, timeout_unit="us")
async def reset_values_and_access(dut):
    """Every register reads its reset value, then keeps exactly its writable bits."""
    bench = CsrBench(dut)
    bench.count_inc = False
    await bench.start()
    dut._log.info("reading reset values")
    assert await bench.read(D.REG_ID) == D.ID_VALUE
    assert await bench.read(D.REG_VERSION) == expected_version(dut)
    for addr in RW_REGISTERS:
        value = await bench.read(addr)
        assert value == 0, f"register {addr:#x} resets to {value:#x}"
    status = await bench.read(D.REG_STATUS)
    assert status == 0, f"STATUS {status:#x} after reset with the transport idle and READY clear, expected 0"
    for addr in RO_REGISTERS[3:]:
        assert await bench.read(addr) == 0, f"register {addr:#x} not zero after reset"

    dut._log.info("unmapped addresses read 0 and ignore writes")
    for addr in (0x018, 0x01C, 0x034, 0x0FC, 0x11C, 0x1FC, 0x20C, 0xFFFC):
        await bench.write(addr, 0xFFFFFFFF)
        assert await bench.read(addr) == 0

    dut._log.info("writing ones and random values")
    rng = random.Random(3)
    for pattern in (0xFFFFFFFF, None, None, 0):
        for addr, mask in RW_REGISTERS.items():
            value = rng.getrandbits(32) if pattern is None else pattern
            await bench.write(addr, value)
            got = await bench.read(addr)
            assert got == value & mask, f"register {addr:#x}: wrote {value:#x}, read {got:#x}"

    dut._log.info("read-only registers ignore writes")
    for addr in (D.REG_ID, D.REG_VERSION, D.REG_STATUS, D.REG_FATAL_CAUSE, D.REG_SQ_HEAD, D.REG_CQ_TAIL):
        before = await bench.read(addr)
        await bench.write(addr, 0x5A5A5A5A)
        assert await bench.read(addr) == before


@cocotb.test(timeout_time=200, timeout_unit="us")
async def status_and_port_values(dut):
    """STATUS, FATAL_CAUSE, SQ_HEAD and CQ_TAIL show their ports; outputs follow registers."""
    bench = CsrBench(dut)
    bench.count_inc = False
    await bench.start()
    for ready, fatal, idle in ((0, 0, 0), (1, 0, 1), (1, 1, 0), (0, 1, 1), (0, 0, 1), (1, 0, 0)):
        dut.engine_ready.value = ready
        dut.hq_fatal.value = fatal
        dut.xp_idle.value = idle
        dut.hq_fatal_cause.value = 2 if fatal else 0
        dut.hq_sq_head.value = 0x1234 + ready
        dut.hq_cq_tail.value = 0xBEEF - idle
        # XPORT_IDLE reads 0 until READY is set
        expected = ready << D.STATUS_READY_BIT | fatal << D.STATUS_FATAL_BIT | (idle & ready) << D.STATUS_XPORT_IDLE_BIT
        status = await bench.read(D.REG_STATUS)
        assert status == expected, f"STATUS {status:#x} with READY {ready}, FATAL {fatal}, transport idle {idle}; expected {expected:#x}"
        assert await bench.read(D.REG_FATAL_CAUSE) == (2 if fatal else 0)
        assert await bench.read(D.REG_SQ_HEAD) == 0x1234 + ready
        assert await bench.read(D.REG_CQ_TAIL) == 0xBEEF - idle

    dut._log.info("checking configuration outputs")
    rng = random.Random(5)
    values = {}
    for addr, mask in RW_REGISTERS.items():
        values[addr] = rng.getrandbits(32) & mask
        await bench.write(addr, values[addr])
    await ClockCycles(dut.clk, 2)
    for addr, name, shift, width in OUTPUT_FIELDS:
        expected = values[addr] >> shift & (1 << width) - 1
        got = int(getattr(dut, name).value)
        assert got == expected, f"{name}: {got:#x}, expected {expected:#x}"
    for low, high, name in OUTPUT_PAIRS:
        expected = values[high] << 32 | values[low]
        got = int(getattr(dut, name).value)
        assert got == expected, f"{name}: {got:#x}, expected {expected:#x}"


@cocotb.test(timeout_time=200, timeout_unit="us")
async def write_strobes(dut):
    """Only the bytes named by the strobe change."""
    bench = CsrBench(dut)
    bench.count_inc = False
    await bench.start()
    rng = random.Random(9)
    shadow = {addr: 0 for addr in RW_REGISTERS}
    for step in range(160):
        addr = rng.choice(list(RW_REGISTERS))
        value = rng.getrandbits(32)
        strobe = rng.randrange(1, 16)
        await bench.write(addr, value, strobe)
        merged = shadow[addr]
        for lane in range(4):
            if strobe >> lane & 1:
                merged = merged & ~(0xFF << 8 * lane) | value & 0xFF << 8 * lane
        shadow[addr] = merged & RW_REGISTERS[addr]
        got = await bench.read(addr)
        assert got == shadow[addr], f"step {step}: {addr:#x} strobe {strobe:#x} read {got:#x}, expected {shadow[addr]:#x}"
    dut._log.info("160 strobed writes matched")


async def handshake(dut, valid, ready):
    """Hold valid from a falling edge until ready is seen at a rising edge."""
    valid.value = 1
    while True:
        await ReadOnly()
        accepted = int(ready.value)
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        if accepted:
            break
    valid.value = 0


async def drive_raw_write(dut, addr, value, w_first, gap):
    """Drive AW and W by hand in either order, then take B."""
    first, second = ("w", "aw") if w_first else ("aw", "w")
    dut._log.info(f"raw write, {first} first, gap {gap}")
    dut.s_axil_awaddr.value = addr
    dut.s_axil_wdata.value = value
    dut.s_axil_wstrb.value = 0xF
    dut.s_axil_bready.value = 0
    await FallingEdge(dut.clk)
    for name in (first, second):
        if name == "aw":
            await handshake(dut, dut.s_axil_awvalid, dut.s_axil_awready)
        else:
            await handshake(dut, dut.s_axil_wvalid, dut.s_axil_wready)
        if gap:
            await ClockCycles(dut.clk, gap, rising=False)
        if name == first:
            await ReadOnly()
            assert int(dut.s_axil_bvalid.value) == 0, "B before both AW and W"
            await FallingEdge(dut.clk)
    await handshake(dut, dut.s_axil_bready, dut.s_axil_bvalid)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def write_channel_order(dut):
    """AW and W are taken in either order and at any distance."""
    dut.s_axil_awvalid.value = 0
    dut.s_axil_wvalid.value = 0
    dut.s_axil_bready.value = 0
    dut.s_axil_arvalid.value = 0
    dut.s_axil_rready.value = 0
    dut.s_axil_awaddr.value = 0
    dut.s_axil_wdata.value = 0
    dut.s_axil_wstrb.value = 0
    dut.s_axil_araddr.value = 0
    bench = CsrBench(dut)
    bench.count_inc = False
    bench.use_master = False
    await bench.start()
    rng = random.Random(13)
    for w_first in (False, True):
        for gap in (0, 1, 5):
            value = rng.getrandbits(32)
            await drive_raw_write(dut, D.REG_WR_TIMEOUT, value, w_first, gap)
            await ClockCycles(dut.clk, 1)
            assert int(dut.csr_wr_timeout.value) == value


@cocotb.test(timeout_time=200, timeout_unit="us")
async def doorbell_and_credit_load(dut):
    """SQ_TAIL rings the doorbell; CREDIT_LOAD pulses only while STATUS.XPORT_IDLE is set."""
    bench = CsrBench(dut)
    bench.count_inc = False
    await bench.start()
    pulses = {"doorbell": [], "credit": []}

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.csr_sq_doorbell.value):
                pulses["doorbell"].append(int(dut.csr_sq_tail.value))
            if int(dut.csr_credit_load.value):
                pulses["credit"].append((int(dut.csr_ctl_credits.value), int(dut.csr_bulk_credits.value)))

    cocotb.start_soon(watch())
    await bench.write(D.REG_CTL_CREDITS, 200)
    await bench.write(D.REG_BULK_CREDITS, 256)
    for tail in (5, 9, 0xFFFF):
        await bench.write(D.REG_SQ_TAIL, tail)
    await ClockCycles(dut.clk, 3)
    assert pulses["doorbell"] == [5, 9, 0xFFFF], pulses["doorbell"]

    dut._log.info("CREDIT_LOAD before READY, with the transport idle")
    await bench.write(D.REG_CONTROL, 0x2)
    await ClockCycles(dut.clk, 3)
    assert pulses["credit"] == [], "credit load before READY, while STATUS.XPORT_IDLE reads 0"
    dut.engine_ready.value = 1

    dut._log.info("CREDIT_LOAD with the transport busy")
    dut.xp_idle.value = 0
    await bench.write(D.REG_CONTROL, 0x3)
    await ClockCycles(dut.clk, 3)
    assert pulses["credit"] == [], "credit load while the transport was busy"
    assert await bench.read(D.REG_CONTROL) == 0x1, "CREDIT_LOAD must read 0"
    dut.xp_idle.value = 1
    await bench.write(D.REG_CONTROL, 0x3)
    await bench.write(D.REG_CONTROL, 0x1)
    await ClockCycles(dut.clk, 3)
    assert pulses["credit"] == [(200, 256)], pulses["credit"]
    assert int(dut.csr_enable.value) == 1


async def table_command(bench, cmd_addr, command):
    await bench.write(cmd_addr, command)
    for _ in range(200):
        if not await bench.read(cmd_addr) & 1:
            return
    raise AssertionError(f"table command at {cmd_addr:#x} stayed busy")


@cocotb.test(timeout_time=200, timeout_unit="us")
async def communicator_table(dut):
    """COMM_* indirect writes and reads, with loader lookups running beside them."""
    bench = CsrBench(dut)
    bench.count_inc = False
    await bench.start()
    rng = random.Random(21)
    bench.loader_lookups = True
    for index in rng.sample(range(D.COMM_COUNT), 40):
        entry = (rng.getrandbits(1), rng.getrandbits(16), rng.getrandbits(16), rng.getrandbits(14))
        valid, size, rank, base = entry
        await bench.write(D.REG_COMM_INDEX, index)
        await bench.write(D.REG_COMM_SIZE_RANK, rank << 16 | size)
        await bench.write(D.REG_COMM_BASE, valid << 31 | base)
        bench.inflight = index
        await table_command(bench, D.REG_COMM_CMD, D.TABLE_CMD_WRITE)
        bench.comm_model[index] = entry
        await ClockCycles(dut.clk, 2)
        bench.inflight = None
    dut._log.info("reading entries back through COMM_CMD")
    for index in range(D.COMM_COUNT):
        await bench.write(D.REG_COMM_INDEX, index)
        await bench.write(D.REG_COMM_SIZE_RANK, 0xDEADBEEF)
        await table_command(bench, D.REG_COMM_CMD, D.TABLE_CMD_READ)
        valid, size, rank, base = bench.comm_model.get(index, (0, 0, 0, 0))
        assert await bench.read(D.REG_COMM_SIZE_RANK) == rank << 16 | size
        assert await bench.read(D.REG_COMM_BASE) == valid << 31 | base
    bench.loader_lookups = False
    await ClockCycles(dut.clk, 4)
    assert not bench.lookup_errors, bench.lookup_errors[:5]
    dut._log.info(f"{bench.lookups_checked} loader lookups matched")

    dut._log.info("busy holds while the loader looks up every cycle")
    bench.hold_comm = 5
    await ClockCycles(dut.clk, 2)
    await bench.write(D.REG_COMM_CMD, D.TABLE_CMD_READ)
    assert await bench.read(D.REG_COMM_CMD) & 1 == 1
    bench.hold_comm = None
    await ClockCycles(dut.clk, 2)
    assert await bench.read(D.REG_COMM_CMD) & 1 == 0
    assert not bench.lookup_errors, bench.lookup_errors[:5]


@cocotb.test(timeout_time=200, timeout_unit="us")
async def rank_map(dut):
    """RANKMAP_* indirect access and one-cycle loader lookups share one RAM port."""
    bench = CsrBench(dut)
    bench.count_inc = False
    await bench.start()
    rng = random.Random(33)
    bench.loader_lookups = True
    indexes = rng.sample(range(D.RANKMAP_COUNT), 60) + [0, D.RANKMAP_COUNT - 1]
    for index in indexes:
        peer = rng.getrandbits(16)
        await bench.write(D.REG_RANKMAP_INDEX, index)
        await bench.write(D.REG_RANKMAP_PEER, peer)
        bench.inflight = index
        await table_command(bench, D.REG_RANKMAP_CMD, D.TABLE_CMD_WRITE)
        bench.rankmap_model[index] = peer
        await ClockCycles(dut.clk, 2)
        bench.inflight = None
    dut._log.info("reading the rank map back")
    for index in indexes:
        await bench.write(D.REG_RANKMAP_INDEX, index)
        await bench.write(D.REG_RANKMAP_PEER, 0)
        await table_command(bench, D.REG_RANKMAP_CMD, D.TABLE_CMD_READ)
        got = await bench.read(D.REG_RANKMAP_PEER)
        assert got == bench.rankmap_model[index], f"rank map {index}: {got:#x}"
    bench.loader_lookups = False
    await ClockCycles(dut.clk, 4)
    assert not bench.lookup_errors, bench.lookup_errors[:5]
    assert bench.lookups_checked > 50
    dut._log.info(f"{bench.lookups_checked} loader lookups matched")

    dut._log.info("busy holds while the loader owns the port")
    bench.hold_rank = indexes[0]
    await ClockCycles(dut.clk, 2)
    await bench.write(D.REG_RANKMAP_INDEX, indexes[1])
    await bench.write(D.REG_RANKMAP_PEER, 0x7777)
    await bench.write(D.REG_RANKMAP_CMD, D.TABLE_CMD_WRITE)
    for _ in range(3):
        assert await bench.read(D.REG_RANKMAP_CMD) & 1 == 1
    bench.hold_rank = None
    await ClockCycles(dut.clk, 3)
    assert await bench.read(D.REG_RANKMAP_CMD) & 1 == 0
    await table_command(bench, D.REG_RANKMAP_CMD, D.TABLE_CMD_READ)
    assert await bench.read(D.REG_RANKMAP_PEER) == 0x7777
    assert not bench.lookup_errors, bench.lookup_errors[:5]


@cocotb.test(timeout_time=200, timeout_unit="us")
async def counter_snapshot(dut):
    """A COUNTER_SELECT write snapshots all 64 bits consistently."""
    bench = CsrBench(dut)
    await bench.start()
    await ClockCycles(dut.clk, 300)
    dut._log.info("snapshots with the increments stopped")
    bench.count_inc = False
    await ClockCycles(dut.clk, 3)
    for index in range(D.COUNTER_COUNT):
        await bench.write(D.REG_COUNTER_SELECT, index)
        value = await bench.read(D.REG_COUNTER_HI) << 32 | await bench.read(D.REG_COUNTER_LO)
        assert value == bench.counts[index], f"counter {index}: {value}, expected {bench.counts[index]}"
        assert value > 0

    dut._log.info("snapshots across a 32-bit carry with increments running")
    for index in range(D.COUNTER_COUNT):
        start = (index + 1) << 32 | 0xFFFFFF00
        dut.count_lo_q[index].value = start & 0xFFFFFFFF
        dut.count_hi_q[index].value = start >> 32
        dut.count_carry_q[index].value = 0
        bench.counts[index] = start
    await RisingEdge(dut.clk)
    bench.count_inc = True
    for _ in range(40):
        index = random.randrange(D.COUNTER_COUNT)
        before = bench.counts[index]
        await bench.write(D.REG_COUNTER_SELECT, index)
        after = bench.counts[index]
        value = await bench.read(D.REG_COUNTER_HI) << 32 | await bench.read(D.REG_COUNTER_LO)
        assert before <= value <= after, f"counter {index}: snapshot {value:#x} outside [{before:#x}, {after:#x}]"
    bench.count_inc = False


@cocotb.test(timeout_time=200, timeout_unit="us")
async def reset_in_traffic(dut):
    """A reset in mid-traffic restores reset values; the first access after it works."""
    bench = CsrBench(dut)
    bench.count_inc = False
    await bench.start()
    await bench.write(D.REG_RUN_TIMEOUT, 0x12345678)
    await bench.write(D.REG_COMM_INDEX, 7)
    write = cocotb.start_soon(bench.write(D.REG_WR_TIMEOUT, 0xCAFEF00D))
    await ClockCycles(dut.clk, 1)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3)
    write.cancel()
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
    assert await bench.read(D.REG_RUN_TIMEOUT) == 0
    assert await bench.read(D.REG_COMM_INDEX) == 0
    assert await bench.read(D.REG_WR_TIMEOUT) == 0
    await bench.write(D.REG_WR_TIMEOUT, 0xA5)
    assert await bench.read(D.REG_WR_TIMEOUT) == 0xA5


@cocotb.test(timeout_time=200, timeout_unit="us")
async def write_held_across_reset(dut):
    """AW and W held through the release of reset are taken in the first cycle after it, once, and B follows."""
    dut.s_axil_bready.value = 1
    dut.s_axil_arvalid.value = 0
    dut.s_axil_rready.value = 0
    dut.s_axil_araddr.value = 0
    dut.s_axil_awaddr.value = D.REG_WR_TIMEOUT
    dut.s_axil_wdata.value = 0x5EED_0001
    dut.s_axil_wstrb.value = 0xF
    dut.s_axil_awvalid.value = 1
    dut.s_axil_wvalid.value = 1
    bench = CsrBench(dut)
    bench.count_inc = False
    bench.use_master = False
    await bench.start(settle=False)

    # watch every cycle from the release, a ready seen in a cycle takes the transfer at its end
    aw_cycle = w_cycle = b_cycle = None
    for cycle in range(20):
        await ReadOnly()
        if aw_cycle is None and int(dut.s_axil_awready.value):
            aw_cycle = cycle
        if w_cycle is None and int(dut.s_axil_wready.value):
            w_cycle = cycle
        if int(dut.s_axil_bvalid.value):
            b_cycle = cycle
            break
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        if aw_cycle is not None:
            dut.s_axil_awvalid.value = 0
        if w_cycle is not None:
            dut.s_axil_wvalid.value = 0
    dut._log.info(f"AW taken in cycle {aw_cycle}, W in cycle {w_cycle}, BVALID in cycle {b_cycle}")
    assert aw_cycle is not None and w_cycle is not None, "AW or W never accepted"
    assert b_cycle is not None, "no write response"
    assert b_cycle > max(aw_cycle, w_cycle), "BVALID in the cycle of the AW and W handshakes"
    assert (aw_cycle, w_cycle) == (0, 0), f"AW taken in cycle {aw_cycle} and W in cycle {w_cycle} after release, expected both in cycle 0"

    # take B and check that exactly one write took effect
    await FallingEdge(dut.clk)
    dut.s_axil_awvalid.value = 0
    dut.s_axil_wvalid.value = 0
    await ClockCycles(dut.clk, 10)
    await ReadOnly()
    assert int(dut.s_axil_bvalid.value) == 0, "a second write response"
    assert int(dut.csr_wr_timeout.value) == 0x5EED_0001


def idle_raw_channels(dut):
    for name in ("awvalid", "wvalid", "bready", "arvalid", "rready", "awaddr", "wdata", "wstrb", "araddr"):
        getattr(dut, f"s_axil_{name}").value = 0


async def raw_read(dut, addr, hold=0):
    """Drive AR by hand, keep RREADY low for `hold` cycles of RVALID, and return RDATA."""
    dut.s_axil_araddr.value = addr
    await handshake(dut, dut.s_axil_arvalid, dut.s_axil_arready)
    held = 0
    data = None
    while True:
        await ReadOnly()
        if int(dut.s_axil_rvalid.value):
            seen = int(dut.s_axil_rdata.value)
            assert data is None or seen == data, f"RDATA changed from {data:#x} to {seen:#x} while RREADY was low"
            data = seen
            if held == hold:
                break
            held += 1
        await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.s_axil_rready.value = 1
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.s_axil_rready.value = 0
    return data


@cocotb.test(timeout_time=200, timeout_unit="us")
async def read_beside_write(dut):
    """A read offered around a write of the same register returns the value before the write when taken with it."""
    idle_raw_channels(dut)
    bench = CsrBench(dut)
    bench.count_inc = False
    bench.use_master = False
    await bench.start()
    rng = random.Random(41)
    addr = D.REG_RUN_TIMEOUT
    old = 0
    together = 0
    for offset in (-2, -1, 0, 0, 1, 2, 0):
        new = rng.getrandbits(32)
        dut._log.info(f"write {new:#x} with a read offered {offset} cycles after it")
        await FallingEdge(dut.clk)
        dut.s_axil_awaddr.value = addr
        dut.s_axil_wdata.value = new
        dut.s_axil_wstrb.value = 0xF
        dut.s_axil_araddr.value = addr
        dut.s_axil_bready.value = 1
        dut.s_axil_rready.value = 1
        aw_cycle = w_cycle = write_cycle = read_cycle = None
        data = None
        cycle = 0
        for cycle in range(40):
            if cycle == max(0, -offset) and aw_cycle is None:
                dut.s_axil_awvalid.value = 1
                dut.s_axil_wvalid.value = 1
            if cycle == max(0, offset) and read_cycle is None:
                dut.s_axil_arvalid.value = 1
            await ReadOnly()
            aw = int(dut.s_axil_awvalid.value) and int(dut.s_axil_awready.value)
            w = int(dut.s_axil_wvalid.value) and int(dut.s_axil_wready.value)
            ar = int(dut.s_axil_arvalid.value) and int(dut.s_axil_arready.value)
            if int(dut.s_axil_rvalid.value):
                data = int(dut.s_axil_rdata.value)
            await FallingEdge(dut.clk)
            if aw:
                aw_cycle = cycle
                dut.s_axil_awvalid.value = 0
            if w:
                w_cycle = cycle
                dut.s_axil_wvalid.value = 0
            if write_cycle is None and aw_cycle is not None and w_cycle is not None:
                write_cycle = max(aw_cycle, w_cycle)
            if ar:
                read_cycle = cycle
                dut.s_axil_arvalid.value = 0
            if write_cycle is not None and read_cycle is not None and data is not None and cycle > write_cycle + 2:
                break
        assert write_cycle is not None and read_cycle is not None, "write or read never taken"
        assert data is not None, "no read response"
        want = new if read_cycle > write_cycle else old
        if read_cycle == write_cycle:
            together += 1
        dut._log.info(f"write taken in cycle {write_cycle}, read in cycle {read_cycle}, read {data:#x}")
        assert data == want, f"read taken in cycle {read_cycle} beside a write taken in cycle {write_cycle} returned {data:#x}, expected {want:#x}"
        assert int(dut.csr_run_timeout.value) == new
        old = new
    dut._log.info(f"{together} reads taken in the cycle of their write")


@cocotb.test(timeout_time=200, timeout_unit="us")
async def read_response_held(dut):
    """RVALID and RDATA hold while RREADY is low, and the next read sees the next value."""
    idle_raw_channels(dut)
    bench = CsrBench(dut)
    bench.count_inc = False
    bench.use_master = False
    await bench.start()
    rng = random.Random(43)
    for hold in (1, 3, 8):
        value = rng.getrandbits(32)
        await drive_raw_write(dut, D.REG_WR_TIMEOUT, value, False, 0)
        dut._log.info(f"read of {value:#x} with RREADY low for {hold} cycles")
        seen = await raw_read(dut, D.REG_WR_TIMEOUT, hold)
        assert seen == value, f"read {seen:#x} after holding the response {hold} cycles, expected {value:#x}"
    assert await raw_read(dut, D.REG_ID) == D.ID_VALUE


async def offer_behind_response(dut, offer, hold, first, second, late=3):
    """Write `first` to IRQ_DATA, offer `second` two cycles after it is taken, and hold each B for `hold` cycles.

    With `offer` set to address or data only that half is offered then, and
    the other half follows `late` cycles after it is taken.
    """
    await FallingEdge(dut.clk)
    dut.s_axil_awaddr.value = D.REG_IRQ_DATA
    dut.s_axil_wdata.value = first
    dut.s_axil_wstrb.value = 0xF
    dut.s_axil_awvalid.value = 1
    dut.s_axil_wvalid.value = 1
    dut.s_axil_bready.value = 0
    early = {"together": ("aw", "w"), "address": ("aw",), "data": ("w",)}[offer]
    taken = {"aw": [], "w": []}
    responses = []
    waited = 0
    second_offer = None
    late_offer = None
    for cycle in range(80):
        await ReadOnly()
        valid = {"aw": int(dut.s_axil_awvalid.value), "w": int(dut.s_axil_wvalid.value)}
        ready = {"aw": int(dut.s_axil_awready.value), "w": int(dut.s_axil_wready.value)}
        bvalid = int(dut.s_axil_bvalid.value)
        bready = int(dut.s_axil_bready.value)

        # Check the readies and BVALID against the transfers of earlier cycles
        for channel in ("aw", "w"):
            assert not (ready[channel] and len(taken[channel]) > len(responses)), (
                f"{channel.upper()}READY high in cycle {cycle} with a write response pending "
                f"({channel.upper()} taken in cycles {taken[channel]}, B taken in cycles {responses})"
            )
        writes = min(len(taken["aw"]), len(taken["w"]))
        assert not (bvalid and writes <= len(responses)), (
            f"BVALID in cycle {cycle} with {writes} writes taken and {len(responses)} responses already taken"
        )

        # Record this cycle's transfers
        for channel in ("aw", "w"):
            if valid[channel] and ready[channel]:
                taken[channel].append(cycle)
        if bvalid and bready:
            responses.append(cycle)
            if len(responses) == 1:
                shown = int(dut.csr_irq_data.value)
                assert shown == first, f"IRQ_DATA shows {shown:#x} at the first response, expected {first:#x}"
        elif bvalid:
            waited += 1
        if len(responses) == 2 and cycle == responses[1] + 8:
            break

        # Drive the next cycle
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        following = cycle + 1
        for channel in ("aw", "w"):
            if valid[channel] and ready[channel]:
                getattr(dut, f"s_axil_{channel}valid").value = 0
        if second_offer is None and taken["aw"] and taken["w"]:
            second_offer = max(taken["aw"][0], taken["w"][0]) + 2
        if following == second_offer:
            dut.s_axil_wdata.value = second
            for channel in early:
                getattr(dut, f"s_axil_{channel}valid").value = 1
        if late_offer is None and len(early) == 1 and len(taken[early[0]]) == 2:
            late_offer = taken[early[0]][1] + late
        if following == late_offer:
            getattr(dut, f"s_axil_{'w' if early == ('aw',) else 'aw'}valid").value = 1
        if bvalid and bready:
            dut.s_axil_bready.value = int(len(responses) == 2)
            waited = 0
        elif waited >= hold:
            dut.s_axil_bready.value = 1
    else:
        raise AssertionError(f"no second response in 80 cycles: AW taken in {taken['aw']}, W in {taken['w']}, B in {responses}")

    dut._log.info(f"AW taken in cycles {taken['aw']}, W in {taken['w']}, B in {responses}")
    await FallingEdge(dut.clk)
    dut.s_axil_bready.value = 0
    assert len(taken["aw"]) == 2 and len(taken["w"]) == 2, f"AW taken in cycles {taken['aw']}, W in {taken['w']}, expected two each"
    for channel in early:
        assert taken[channel][1] == responses[0] + 1, (
            f"second {channel.upper()} taken in cycle {taken[channel][1]}, expected {responses[0] + 1}, "
            f"the cycle after the first response in cycle {responses[0]}"
        )
    shown = int(dut.csr_irq_data.value)
    assert shown == second, f"IRQ_DATA shows {shown:#x} after both writes, expected {second:#x}"


OFFERS = {"together": "address and data together", "address": "address alone", "data": "data alone"}


@cocotb.test(timeout_time=200, timeout_unit="us")
async def write_behind_response(dut):
    """A write offered while the last write response waits is taken in the cycle after that response."""
    idle_raw_channels(dut)
    bench = CsrBench(dut)
    bench.count_inc = False
    bench.use_master = False
    await bench.start()
    dut.engine_ready.value = 1
    await ClockCycles(dut.clk, 2)
    rng = random.Random(47)
    for offer in ("together", "address", "data"):
        for hold in (2, 5):
            first = rng.getrandbits(32)
            second = rng.getrandbits(32)
            dut._log.info(f"second write offered as {OFFERS[offer]} behind a response held {hold} cycles")
            await offer_behind_response(dut, offer, hold, first, second)
            value = await raw_read(dut, D.REG_IRQ_DATA)
            assert value == second, f"IRQ_DATA reads {value:#x} after the second write, expected {second:#x}"
