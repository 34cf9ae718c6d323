"""Top checker self-test: legal port traffic passes, each illegal sequence is caught."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge

# failure identifiers of mdo_top_checker
F_AXIL_B_REQUEST = 5
F_AW_HOLD = 10
F_AR_HOLD = 13
F_AR_LEN = 18
F_AW_2K = 21
F_AR_2K = 22
F_WLAST = 23
F_ARID_UNIQUE = 25
F_RID_KNOWN = 26
F_WR_HOLD = 30
F_CTL_HOLD = 31
F_RESET_LOW = 35
F_RESET_QUIET = 36
F_PAIRING = 37
FAIL_IDS = 38

SEND_INLINE = 1
RDMA_READ = 2

# every stub input of the engine that the bench drives, with its idle value
DRIVEN = [
    "s_axil_awvalid", "s_axil_awaddr", "s_axil_wvalid", "s_axil_wdata", "s_axil_wstrb",
    "s_axil_bready", "s_axil_arvalid", "s_axil_araddr", "s_axil_rready",
    "s_axil_awready", "s_axil_wready", "s_axil_bvalid", "s_axil_bresp", "s_axil_arready",
    "s_axil_rvalid", "s_axil_rdata", "s_axil_rresp",
    "m_axi_awvalid", "m_axi_awready", "m_axi_awid", "m_axi_awaddr", "m_axi_awlen",
    "m_axi_wvalid", "m_axi_wready", "m_axi_wdata", "m_axi_wstrb", "m_axi_wlast",
    "m_axi_bvalid", "m_axi_bready", "m_axi_bid", "m_axi_bresp",
    "m_axi_arvalid", "m_axi_arready", "m_axi_arid", "m_axi_araddr", "m_axi_arlen",
    "m_axi_rvalid", "m_axi_rready", "m_axi_rid", "m_axi_rdata", "m_axi_rresp", "m_axi_rlast",
    "m_axis_wr_tvalid", "m_axis_wr_tready", "m_axis_wr_tdata",
    "s_axis_cpl_tvalid", "s_axis_cpl_tready", "s_axis_cpl_tdata",
    "m_axis_ctl_tvalid", "m_axis_ctl_tready", "m_axis_ctl_tdata",
    "s_axis_ctl_tvalid", "s_axis_ctl_tready", "s_axis_ctl_tdata", "s_axis_ctl_tuser",
    "s_axis_rxd_tvalid", "s_axis_rxd_tready", "s_axis_rxd_tdata", "s_axis_rxd_tuser",
    "s_axis_rxd_tlast",
]

# fixed attributes the engine always drives on both address channels
FIXED = {
    "m_axi_awsize": 7, "m_axi_awburst": 1, "m_axi_awlock": 0, "m_axi_awcache": 3, "m_axi_awprot": 0,
    "m_axi_arsize": 7, "m_axi_arburst": 1, "m_axi_arlock": 0, "m_axi_arcache": 3, "m_axi_arprot": 0,
}


class Stub:
    """Drives the stub's ports one cycle at a time and reads the checker's tallies."""

    def __init__(self, dut):
        self.dut = dut
        self.checker = dut.u_top_checker

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 2, unit="ns").start())
        await self.reset()

    def set(self, **values):
        for name, value in values.items():
            # outputs of the engine are driven through the stub's own inputs
            handle = getattr(self.dut, f"stub_{name}", None)
            if handle is None:
                handle = getattr(self.dut, name)
            handle.value = value

    async def step(self, count=1, **values):
        """Apply values, then let `count` rising edges pass."""
        self.set(**values)
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def reset(self, cycles=4):
        self.set(rst_n=0, **{name: 0 for name in DRIVEN}, **FIXED)
        await self.step(cycles)
        # The checker expects nothing for 8 cycles after the release.
        await self.step(10, rst_n=1)

    def counts(self):
        raw = int(self.checker.fail_counts.value)
        return [(raw >> (16 * index)) & 0xFFFF for index in range(FAIL_IDS)]

    def total(self):
        return int(self.checker.fail_total.value)

    # legal traffic helpers

    async def axil_write(self, address, data, address_first=True):
        if address_first:
            await self.step(s_axil_awvalid=1, s_axil_awaddr=address)
            await self.step(s_axil_awready=1)
            await self.step(s_axil_awvalid=0, s_axil_awready=0, s_axil_wvalid=1, s_axil_wdata=data, s_axil_wstrb=0xF)
            await self.step(s_axil_wready=1)
        else:
            await self.step(s_axil_wvalid=1, s_axil_wdata=data, s_axil_wstrb=0xF, s_axil_awvalid=1, s_axil_awaddr=address)
            await self.step(s_axil_wready=1, s_axil_awready=1)
        await self.step(s_axil_awvalid=0, s_axil_awready=0, s_axil_wvalid=0, s_axil_wready=0)
        await self.step(2, s_axil_bvalid=1, s_axil_bresp=0)
        await self.step(s_axil_bready=1)
        await self.step(s_axil_bvalid=0, s_axil_bready=0)

    async def axil_read(self, address, data):
        await self.step(s_axil_arvalid=1, s_axil_araddr=address, s_axil_arready=1)
        await self.step(s_axil_arvalid=0, s_axil_arready=0)
        await self.step(3, s_axil_rvalid=1, s_axil_rdata=data, s_axil_rresp=0)
        await self.step(s_axil_rready=1)
        await self.step(s_axil_rvalid=0, s_axil_rready=0)

    async def ar(self, ident, address, length, stall=1):
        await self.step(stall, m_axi_arvalid=1, m_axi_arid=ident, m_axi_araddr=address, m_axi_arlen=length)
        await self.step(m_axi_arready=1)
        await self.step(m_axi_arvalid=0, m_axi_arready=0)

    async def r_beats(self, ident, beats, stall_at=None):
        for beat in range(beats):
            self.set(m_axi_rvalid=1, m_axi_rid=ident, m_axi_rdata=(ident << 8) | beat,
                     m_axi_rresp=0, m_axi_rlast=int(beat == beats - 1))
            if beat == stall_at:
                await self.step(m_axi_rready=0)
            await self.step(m_axi_rready=1)
        await self.step(m_axi_rvalid=0, m_axi_rready=0, m_axi_rlast=0)

    async def aw(self, ident, address, length, stall=1):
        await self.step(stall, m_axi_awvalid=1, m_axi_awid=ident, m_axi_awaddr=address, m_axi_awlen=length)
        await self.step(m_axi_awready=1)
        await self.step(m_axi_awvalid=0, m_axi_awready=0)

    async def w_beats(self, beats, last_at=None, stall_at=None):
        last_at = beats - 1 if last_at is None else last_at
        for beat in range(beats):
            self.set(m_axi_wvalid=1, m_axi_wdata=beat + 1, m_axi_wstrb=(1 << 128) - 1,
                     m_axi_wlast=int(beat == last_at))
            if beat == stall_at:
                await self.step(m_axi_wready=0)
            await self.step(m_axi_wready=1)
        await self.step(m_axi_wvalid=0, m_axi_wready=0, m_axi_wlast=0)

    async def b(self, ident):
        await self.step(m_axi_bvalid=1, m_axi_bid=ident, m_axi_bresp=0)
        await self.step(m_axi_bready=1)
        await self.step(m_axi_bvalid=0, m_axi_bready=0)

    async def stream(self, prefix, data, stall=0):
        await self.step(stall, **{f"{prefix}_tvalid": 1, f"{prefix}_tdata": data, f"{prefix}_tready": 0})
        await self.step(**{f"{prefix}_tready": 1})
        await self.step(**{f"{prefix}_tvalid": 0, f"{prefix}_tready": 0})

    async def expect(self, ident, sequence):
        """Run an illegal sequence and require failure `ident` to be reported."""
        await self.reset()
        before = self.counts()
        await sequence()
        await self.step(3)
        after = self.counts()
        fired = {index: after[index] - before[index] for index in range(FAIL_IDS) if after[index] != before[index]}
        self.dut._log.info("failures reported: %s", fired)
        assert ident in fired, f"failure {ident} not reported, saw {fired}"
        await self.reset()


def inline_request(tag):
    return SEND_INLINE | (tag << 8) | (64 << 32)


@cocotb.test()
async def legal_traffic(dut):
    """A legal mix on every port reports no failure."""
    stub = Stub(dut)
    await stub.start()
    start = stub.total()

    dut._log.info("register writes and reads")
    await stub.axil_write(0x0C, 1)
    await stub.axil_write(0x80, 16, address_first=False)
    await stub.axil_read(0x08, 1)

    dut._log.info("reads with back-pressure, interleaved IDs, a burst ending at 2 KB")
    await stub.ar(3, 0x1000_0780, 0, stall=2)
    await stub.ar(4, 0x1000_0000, 15)
    await stub.ar(5, 0x2000_0400, 7)
    await stub.r_beats(4, 16, stall_at=3)
    await stub.r_beats(3, 1)
    await stub.ar(3, 0x3000_0080, 1)
    await stub.r_beats(5, 8, stall_at=7)
    await stub.r_beats(3, 2)

    dut._log.info("all 64 read IDs outstanding")
    for ident in range(64):
        await stub.step(m_axi_arvalid=1, m_axi_arid=ident, m_axi_araddr=ident << 11, m_axi_arlen=0, m_axi_arready=1)
    await stub.step(m_axi_arvalid=0, m_axi_arready=0)
    for ident in reversed(range(64)):
        await stub.step(m_axi_rvalid=1, m_axi_rid=ident, m_axi_rlast=1, m_axi_rready=1)
    await stub.step(m_axi_rvalid=0, m_axi_rready=0, m_axi_rlast=0)

    dut._log.info("writes, address first and data first")
    await stub.aw(7, 0x4000_0000, 3)
    await stub.w_beats(4, stall_at=2)
    await stub.w_beats(2)
    await stub.aw(8, 0x4000_0700, 1)
    await stub.b(8)
    await stub.b(7)

    dut._log.info("control messages, requests ahead of beats by eight")
    for tag in range(8):
        await stub.stream("m_axis_wr", inline_request(tag), stall=tag % 2)
    await stub.stream("m_axis_wr", RDMA_READ | (64 << 8))
    for tag in range(8):
        await stub.stream("m_axis_ctl", 0x1234 + tag, stall=(tag + 1) % 2)
    for tag in range(8):
        await stub.stream("m_axis_ctl", 0x5678 + tag)
    for tag in range(8):
        await stub.stream("m_axis_wr", inline_request(tag))

    dut._log.info("reset in mid-traffic")
    stub.set(m_axi_arvalid=1, m_axi_arid=9, m_axi_araddr=0, m_axi_arlen=0)
    await stub.step(1)
    await stub.reset()
    await stub.ar(9, 0, 0)
    await stub.r_beats(9, 1)

    assert stub.total() == start, f"legal traffic reported {stub.total() - start} failures: {stub.counts()}"


@cocotb.test()
async def valid_dropped(dut):
    """AR valid dropped before ready."""
    stub = Stub(dut)
    await stub.start()

    async def sequence():
        await stub.step(m_axi_arvalid=1, m_axi_arid=1, m_axi_arlen=0)
        await stub.step(m_axi_arvalid=0)

    await stub.expect(F_AR_HOLD, sequence)


@cocotb.test()
async def address_changed(dut):
    """AW address changed while waiting for ready."""
    stub = Stub(dut)
    await stub.start()

    async def sequence():
        await stub.step(m_axi_awvalid=1, m_axi_awid=1, m_axi_awaddr=0x100, m_axi_awlen=0)
        await stub.step(m_axi_awaddr=0x180)
        await stub.step(m_axi_awready=1)
        await stub.step(m_axi_awvalid=0, m_axi_awready=0)

    await stub.expect(F_AW_HOLD, sequence)


@cocotb.test()
async def work_request_changed(dut):
    """Work request payload changed while waiting for ready."""
    stub = Stub(dut)
    await stub.start()

    async def sequence():
        await stub.step(m_axis_wr_tvalid=1, m_axis_wr_tdata=inline_request(1))
        await stub.step(m_axis_wr_tdata=inline_request(2))
        await stub.step(m_axis_wr_tready=1)
        await stub.step(m_axis_wr_tvalid=0, m_axis_wr_tready=0)
        await stub.stream("m_axis_ctl", 1)

    await stub.expect(F_WR_HOLD, sequence)


@cocotb.test()
async def control_beat_dropped(dut):
    """Control beat valid dropped before ready."""
    stub = Stub(dut)
    await stub.start()

    async def sequence():
        await stub.step(m_axis_ctl_tvalid=1, m_axis_ctl_tdata=5)
        await stub.step(m_axis_ctl_tvalid=0)

    await stub.expect(F_CTL_HOLD, sequence)


@cocotb.test()
async def read_crosses_2k(dut):
    """Read burst of two beats starting on the last beat of a 2 KB block."""
    stub = Stub(dut)
    await stub.start()

    async def sequence():
        await stub.ar(2, 0x1000_0780, 1)

    await stub.expect(F_AR_2K, sequence)


@cocotb.test()
async def write_crosses_2k(dut):
    """Write burst of 16 beats starting 128 bytes into a 2 KB block."""
    stub = Stub(dut)
    await stub.start()

    async def sequence():
        await stub.aw(2, 0x80, 15)
        await stub.w_beats(16)

    await stub.expect(F_AW_2K, sequence)


@cocotb.test()
async def read_too_long(dut):
    """Read burst of 17 beats."""
    stub = Stub(dut)
    await stub.start()

    async def sequence():
        await stub.ar(2, 0, 16)

    await stub.expect(F_AR_LEN, sequence)


@cocotb.test()
async def duplicate_arid(dut):
    """Second read with an ID that is still outstanding."""
    stub = Stub(dut)
    await stub.start()

    async def sequence():
        await stub.ar(5, 0x0, 0)
        await stub.ar(5, 0x800, 0)

    await stub.expect(F_ARID_UNIQUE, sequence)


@cocotb.test()
async def unknown_rid(dut):
    """Read data for an ID with no read outstanding."""
    stub = Stub(dut)
    await stub.start()

    async def sequence():
        await stub.ar(5, 0x0, 0)
        await stub.r_beats(6, 1)

    await stub.expect(F_RID_KNOWN, sequence)


@cocotb.test()
async def wlast_early(dut):
    """WLAST on beat 3 of a 4-beat burst."""
    stub = Stub(dut)
    await stub.start()

    async def sequence():
        await stub.aw(1, 0, 3)
        await stub.w_beats(3)

    await stub.expect(F_WLAST, sequence)


@cocotb.test()
async def wlast_late(dut):
    """WLAST missing on the last beat of a 2-beat burst."""
    stub = Stub(dut)
    await stub.start()

    async def sequence():
        await stub.aw(1, 0, 1)
        await stub.w_beats(3)

    await stub.expect(F_WLAST, sequence)


@cocotb.test()
async def wlast_data_first(dut):
    """A 2-beat write burst whose address arrives later with AWLEN 2."""
    stub = Stub(dut)
    await stub.start()

    async def sequence():
        await stub.w_beats(2)
        await stub.aw(1, 0, 2)

    await stub.expect(F_WLAST, sequence)


@cocotb.test()
async def transfer_after_reset(dut):
    """A read issued in the fourth cycle after the reset release."""
    stub = Stub(dut)
    await stub.start()

    async def sequence():
        stub.set(rst_n=0)
        await stub.step(3)
        await stub.step(3, rst_n=1)
        await stub.step(m_axi_arvalid=1, m_axi_arid=0, m_axi_araddr=0, m_axi_arlen=0, m_axi_arready=1)
        await stub.step(m_axi_arvalid=0, m_axi_arready=0)

    await stub.expect(F_RESET_QUIET, sequence)


@cocotb.test()
async def valid_in_reset(dut):
    """A work request valid while rst_n is low."""
    stub = Stub(dut)
    await stub.start()

    async def sequence():
        stub.set(rst_n=0)
        await stub.step(2)
        await stub.step(2, m_axis_wr_tvalid=1)
        await stub.step(m_axis_wr_tvalid=0, rst_n=1)

    await stub.expect(F_RESET_LOW, sequence)


@cocotb.test()
async def pairing_lost(dut):
    """Nine SEND_INLINE requests accepted with no control beat."""
    stub = Stub(dut)
    await stub.start()

    async def sequence():
        for tag in range(9):
            await stub.stream("m_axis_wr", inline_request(tag))

    await stub.expect(F_PAIRING, sequence)


@cocotb.test()
async def register_response_unasked(dut):
    """A register write response with no write accepted."""
    stub = Stub(dut)
    await stub.start()

    async def sequence():
        await stub.step(s_axil_bvalid=1, s_axil_bready=1)
        await stub.step(s_axil_bvalid=0, s_axil_bready=0)

    await stub.expect(F_AXIL_B_REQUEST, sequence)
