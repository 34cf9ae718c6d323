"""Host queue interface tests with models of the mover clients, loader, resolver and abort unit."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

from mdo_defs import D
from model.interrupts import InterruptCoalescing, match_timeline

SQ_BASE = 0x10_0000_0000
CQ_BASE = 0x20_0000_3000
IRQ_ADDR = 0x30_0000_0044
BEAT = 128


class HostMemory:
    """Sparse byte memory."""

    def __init__(self):
        self.data = {}

    def write(self, addr, raw):
        for offset, byte in enumerate(raw):
            self.data[addr + offset] = byte

    def read(self, addr, length):
        return bytes(self.data.get(addr + offset, 0) for offset in range(length))


def encode_command(opcode, handle=0, cookie=0, image_addr=0, image_bytes=0, weight=0, limit=0):
    word = (
        opcode << D.SQE_OPCODE_LSB
        | handle << D.SQE_HANDLE_LSB
        | cookie << D.SQE_COOKIE_LSB
        | image_addr << D.SQE_IMAGE_ADDR_LSB
        | image_bytes << D.SQE_IMAGE_BYTES_LSB
        | weight << D.SQE_WEIGHT_LSB
        | limit << D.SQE_LIMIT_LSB
    )
    return word.to_bytes(D.SQE_BITS // 8, "little")


def decode_completion(raw):
    word = int.from_bytes(raw, "little")
    return {
        "opcode": word >> D.CQE_OPCODE_LSB & 0xFF,
        "status": word >> D.CQE_STATUS_LSB & 0xFF,
        "handle": word >> D.CQE_HANDLE_LSB & 0xFF,
        "phase": word >> D.CQE_PHASE_BIT & 1,
        "cookie": word >> D.CQE_COOKIE_LSB & 0xFFFFFFFF,
        "error": word >> D.CQE_ERROR_LSB & 0xFF,
        "detail": word >> D.CQE_DETAIL_LSB & 0xFFFFFFFF,
    }


class HostqBench:
    def __init__(self, dut, seed=1, sq_log2=6, cq_log2=6):
        self.dut = dut
        self.rng = random.Random(seed)
        self.mem = HostMemory()
        self.sq_log2 = sq_log2
        self.cq_log2 = cq_log2
        self.sq_tail = 0
        self.cq_head = 0
        self.cq_phase = 1
        self.consume = True
        self.completions = []
        self.read_errors = []
        self.write_errors = []
        self.rd_requests = []
        self.irq_writes = []
        self.irq_answers = []
        self.cq_write_cycles = []
        self.cq_responses = []
        self.violations = []
        self.ready_rate = 0.7
        self.write_stall = False
        self.write_done_delay = (2, 20)
        self.run_accept = True
        self.command_count = 0
        # loader, resolver and abort models
        self.load_failures = {}
        self.loads = []
        self.configs = {}
        self.held_runs = set()
        self.runs_started = []
        self.run_done_queue = deque()
        self.abort_done_queue = deque()
        self.load_done_queue = deque()
        self.unload_done_queue = deque()
        self.aborts = []
        self.abort_delay = (5, 40)
        self.running = set()
        self.aborting = set()
        self.run_end_behind_abort = set()
        self.ends_while_aborting = []
        self.done_count = 0
        self.abort_count = 0
        self.finish_count = 0
        self.cycle = 0
        self.done_cycles = []
        self.irq_cycles = []

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        dut.rst_n.value = 0
        dut.engine_ready.value = 0
        dut.csr_enable.value = 0
        dut.csr_sq_base.value = SQ_BASE
        dut.csr_sq_size.value = self.sq_log2
        dut.csr_sq_tail.value = 0
        dut.csr_sq_doorbell.value = 0
        dut.csr_cq_base.value = CQ_BASE
        dut.csr_cq_size.value = self.cq_log2
        dut.csr_cq_head.value = 0
        dut.csr_irq_addr.value = IRQ_ADDR
        dut.csr_irq_data.value = 0xC0DE0001
        dut.csr_irq_enable.value = 0
        dut.csr_irq_count.value = 0
        dut.csr_irq_timer.value = 0
        dut.mov_hq_rd_req_ready.value = 0
        dut.mov_hq_rd_valid.value = 0
        dut.mov_hq_rd_data.value = 0
        dut.mov_hq_rd_last.value = 0
        dut.mov_hq_rd_error.value = 0
        dut.mov_hq_wr_req_ready.value = 0
        dut.mov_hq_wr_ready.value = 0
        dut.mov_hq_wr_done_valid.value = 0
        dut.mov_hq_wr_done_error.value = 0
        dut.ldr_load_ready.value = 0
        dut.ldr_load_done_valid.value = 0
        dut.ldr_load_done_handle.value = 0
        dut.ldr_load_done_error.value = 0
        dut.ldr_load_done_detail.value = 0
        dut.ldr_unload_ready.value = 0
        dut.ldr_unload_done_valid.value = 0
        dut.rsv_run_ready.value = 0
        dut.rsv_run_done_valid.value = 0
        dut.rsv_run_done_handle.value = 0
        dut.abt_done_valid.value = 0
        dut.abt_done_sched.value = 0
        dut.abt_done_error.value = 0
        dut.abt_aborting.value = 0
        await ClockCycles(dut.clk, 5)
        dut.rst_n.value = 1
        await ClockCycles(dut.clk, 3)
        dut.engine_ready.value = 1
        dut.csr_enable.value = 1
        for routine in (self._read_client, self._write_client, self._units, self._events, self._software):
            cocotb.start_soon(routine())

    # software side

    async def submit(self, commands):
        """Write commands into the ring and ring the doorbell once."""
        dut = self.dut
        size = 1 << self.sq_log2
        for command in commands:
            self.mem.write(SQ_BASE + self.sq_tail * 64, encode_command(**command))
            self.sq_tail = (self.sq_tail + 1) % size
        await FallingEdge(dut.clk)
        dut.csr_sq_tail.value = self.sq_tail
        dut.csr_sq_doorbell.value = 1
        await FallingEdge(dut.clk)
        dut.csr_sq_doorbell.value = 0

    async def _software(self):
        """Consume completions at CQ_HEAD while the phase bit says they are new."""
        dut = self.dut
        size = 1 << self.cq_log2
        while True:
            await FallingEdge(dut.clk)
            if not self.consume:
                continue
            entry = decode_completion(self.mem.read(CQ_BASE + self.cq_head * 32, 32))
            if entry["phase"] != self.cq_phase:
                continue
            self.completions.append(entry)
            self.cq_head = (self.cq_head + 1) % size
            if self.cq_head == 0:
                self.cq_phase ^= 1
            dut.csr_cq_head.value = self.cq_head

    async def wait_answered(self, count, limit=20000):
        """Wait until `count` completion write responses have been counted."""
        for _ in range(limit):
            if self.done_count >= count:
                return self.done_cycles[count - 1]
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"only {self.done_count} of {count} completion responses arrived")

    async def wait_completions(self, count, limit=20000):
        for step in range(limit):
            if step % 2000 == 1999:
                self.dut._log.info(f"waiting: {len(self.completions)} of {count} completions, {len(self.rd_requests)} reads, head {int(self.dut.hq_sq_head.value)}, cq tail {int(self.dut.hq_cq_tail.value)}")
            if len(self.completions) >= count:
                return
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"only {len(self.completions)} of {count} completions arrived")

    # mover read client

    async def _read_client(self):
        dut = self.dut
        requests = deque()
        beats = deque()
        presenting = False
        beat_fired = False
        while True:
            await FallingEdge(dut.clk)
            if beat_fired:
                beats.popleft()
                presenting = False
            for request in requests:
                request[2] -= 1
            while requests and requests[0][2] <= 0:
                addr, length, _ = requests.popleft()
                count = (length + BEAT - 1) // BEAT
                error = any(low <= addr < high for low, high in self.read_errors)
                for index in range(count):
                    raw = self.mem.read(addr + index * BEAT, BEAT)
                    beats.append((int.from_bytes(raw, "little"), index == count - 1, error))
            dut.mov_hq_rd_req_ready.value = int(self.rng.random() < self.ready_rate)
            if beats and (presenting or self.rng.random() < 0.8):
                data, last, error = beats[0]
                dut.mov_hq_rd_valid.value = 1
                dut.mov_hq_rd_data.value = data
                dut.mov_hq_rd_last.value = int(last)
                dut.mov_hq_rd_error.value = int(error)
                presenting = True
            else:
                dut.mov_hq_rd_valid.value = 0
            await ReadOnly()
            beat_fired = presenting and bool(int(dut.hq_rd_ready.value))
            if int(dut.hq_rd_req_valid.value) and int(dut.mov_hq_rd_req_ready.value):
                addr = int(dut.hq_rd_req_addr.value)
                length = int(dut.hq_rd_req_bytes.value)
                self.rd_requests.append((addr, length))
                ring_end = SQ_BASE + (64 << self.sq_log2)
                if addr % BEAT or length == 0 or length > 2048 or addr // 2048 != (addr + length - 1) // 2048:
                    self.violations.append(f"read request {addr:#x}+{length}")
                if addr < SQ_BASE or addr + length > ring_end:
                    self.violations.append(f"read request {addr:#x}+{length} outside the ring")
                requests.append([addr, length, self.rng.randrange(4, 40)])

    # mover write client

    async def _write_client(self):
        dut = self.dut
        pending = deque()
        dones = deque()
        while True:
            await FallingEdge(dut.clk)
            stall = self.write_stall
            dut.mov_hq_wr_req_ready.value = int(not stall and self.rng.random() < self.ready_rate)
            dut.mov_hq_wr_ready.value = int(not stall and self.rng.random() < self.ready_rate)
            done = None
            if dones and dones[0][0] <= 0:
                done = dones.popleft()
            for item in dones:
                item[0] -= 1
            dut.mov_hq_wr_done_valid.value = int(done is not None)
            dut.mov_hq_wr_done_error.value = int(done is not None and done[1])
            if done is not None and done[2] is not None:
                self.cq_responses.append((self.cycle, done[2], done[1]))
            if done is not None and done[3]:
                self.irq_answers.append(self.cycle)
            await ReadOnly()
            if int(dut.hq_wr_req_valid.value) and int(dut.mov_hq_wr_req_ready.value):
                addr = int(dut.hq_wr_req_addr.value)
                length = int(dut.hq_wr_req_bytes.value)
                if addr % BEAT or length != BEAT:
                    self.violations.append(f"write request {addr:#x}+{length}")
                pending.append(addr)
            if int(dut.hq_wr_valid.value) and int(dut.mov_hq_wr_ready.value):
                if not pending:
                    self.violations.append("write beat before its request")
                    continue
                addr = pending.popleft()
                data = int(dut.hq_wr_data.value).to_bytes(BEAT, "little")
                strobe = int(dut.hq_wr_strb.value)
                if not int(dut.hq_wr_last.value):
                    self.violations.append("single beat without last")
                lanes = [lane for lane in range(BEAT) if strobe >> lane & 1]
                low, high = addr + lanes[0], addr + lanes[-1] + 1
                slot = None
                message = low == IRQ_ADDR and high == IRQ_ADDR + 4
                if message:
                    self.irq_writes.append((int.from_bytes(data[lanes[0] : lanes[0] + 4], "little"), self.done_count))
                elif high - low == 32 and low % 32 == 0 and CQ_BASE <= low < CQ_BASE + (32 << self.cq_log2):
                    slot = (low - CQ_BASE) // 32
                    size = 1 << self.cq_log2
                    if (slot - self.cq_head) % size >= size - 1 or (self.consume is False and False):
                        self.violations.append(f"completion written to slot {slot} with head {self.cq_head}")
                    if len(lanes) != 32:
                        self.violations.append("completion strobe not 32 contiguous bytes")
                    self.cq_write_cycles.append(self.cycle)
                else:
                    self.violations.append(f"write to {low:#x}..{high:#x}")
                error = any(lo <= low < hi for lo, hi in self.write_errors)
                if not error:
                    for lane in lanes:
                        self.mem.data[addr + lane] = data[lane]
                dones.append([self.rng.randrange(*self.write_done_delay), error, slot, message])

    # loader, resolver, abort

    async def _units(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            dut.ldr_load_ready.value = int(self.rng.random() < 0.5)
            dut.ldr_unload_ready.value = int(self.rng.random() < 0.5)
            dut.rsv_run_ready.value = int(self.run_accept and self.rng.random() < 0.5)
            await ReadOnly()
            self.cycle += 1
            self.command_count += int(dut.hq_cnt_command.value)
            if int(dut.hq_cnt_completion.value):
                self.done_count += 1
                self.done_cycles.append(self.cycle)
            self.abort_count += int(dut.hq_cnt_abort.value)
            self.finish_count += int(dut.hq_cnt_run_finished.value)
            if int(dut.hq_wr_req_valid.value) and int(dut.mov_hq_wr_req_ready.value):
                if int(dut.hq_wr_req_addr.value) == IRQ_ADDR // BEAT * BEAT:
                    self.irq_cycles.append(self.cycle)
            if int(dut.hq_sched_cfg_valid.value):
                self.configs[int(dut.hq_sched_cfg_handle.value)] = (
                    int(dut.hq_sched_cfg_weight.value),
                    int(dut.hq_sched_cfg_limit.value),
                )
            if int(dut.hq_load_valid.value) and int(dut.ldr_load_ready.value):
                handle = int(dut.hq_load_handle.value)
                addr = int(dut.hq_load_addr.value)
                if handle not in self.configs:
                    self.violations.append(f"load of handle {handle} without a configuration")
                self.configs.pop(handle, None)
                self.loads.append((handle, addr, int(dut.hq_load_bytes.value)))
                error, detail = self.load_failures.get(addr, (0, 0))
                self.load_done_queue.append([self.rng.randrange(5, 60), handle, error, detail])
            if int(dut.hq_unload_valid.value) and int(dut.ldr_unload_ready.value):
                self.unload_done_queue.append([self.rng.randrange(5, 40), int(dut.hq_unload_handle.value)])
            if int(dut.hq_run_valid.value) and int(dut.rsv_run_ready.value):
                handle = int(dut.hq_run_handle.value)
                if handle in self.aborting:
                    self.violations.append(f"run of handle {handle} started while it aborts")
                self.runs_started.append(handle)
                self.running.add(handle)
                if handle not in self.held_runs:
                    self.run_done_queue.append([self.rng.randrange(5, 80), handle])

            # The abort unit takes an abort only for a running handle whose
            # end does not arrive in the same cycle
            if int(dut.hq_abort_valid.value):
                handle = int(dut.hq_abort_handle.value)
                ending = int(dut.rsv_run_done_valid.value) and int(dut.rsv_run_done_handle.value) == handle
                if handle in self.running and handle not in self.aborting and not ending:
                    self.aborts.append(handle)
                    self.aborting.add(handle)
                    self.abort_done_queue.append([self.rng.randrange(*self.abort_delay), handle, D.ERR_HOST_ABORT])
                    if handle in self.run_end_behind_abort:
                        self.run_done_queue.append([0, handle])

    async def _events(self):
        """Valid-only end events, one per port per cycle, and the aborting flags."""
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            for queue, valid in (
                (self.run_done_queue, dut.rsv_run_done_valid),
                (self.abort_done_queue, dut.abt_done_valid),
                (self.load_done_queue, dut.ldr_load_done_valid),
                (self.unload_done_queue, dut.ldr_unload_done_valid),
            ):
                valid.value = 0
                for item in queue:
                    item[0] -= 1
                ready = [item for item in queue if item[0] <= 0]
                if not ready:
                    continue
                item = ready[0]
                queue.remove(item)
                valid.value = 1
                if queue is self.run_done_queue:
                    dut.rsv_run_done_handle.value = item[1]
                    if item[1] in self.aborting:
                        self.ends_while_aborting.append(item[1])
                    else:
                        self.running.discard(item[1])
                elif queue is self.abort_done_queue:
                    dut.abt_done_sched.value = item[1]
                    dut.abt_done_error.value = item[2]
                    self.aborting.discard(item[1])
                    self.running.discard(item[1])
                elif queue is self.load_done_queue:
                    dut.ldr_load_done_handle.value = item[1]
                    dut.ldr_load_done_error.value = item[2]
                    dut.ldr_load_done_detail.value = item[3]
            dut.abt_aborting.value = sum(1 << handle for handle in self.aborting)

    def check(self, expected):
        """Compare completions with the expected ones by cookie."""
        got = {entry["cookie"]: entry for entry in self.completions}
        assert len(got) == len(self.completions), "a cookie completed twice"
        assert not self.violations, self.violations[:5]
        aborted = [entry for entry in self.completions if entry["opcode"] == D.CMD_RUN and entry["status"] == D.ST_ABORTED]
        assert self.abort_count == len(aborted), f"abort counter {self.abort_count}, {len(aborted)} RUN completions ABORTED"
        finished = [entry for entry in self.completions if entry["opcode"] == D.CMD_RUN and entry["status"] == D.ST_OK]
        assert self.finish_count == len(finished), f"finished-run counter {self.finish_count}, {len(finished)} RUN completions OK"
        for cookie, fields in expected.items():
            assert cookie in got, f"no completion for cookie {cookie:#x}"
            for name, value in fields.items():
                assert got[cookie][name] == value, f"cookie {cookie:#x}: {name} {got[cookie][name]}, expected {value}"
        assert set(got) <= set(expected), f"unexpected completions {sorted(set(got) - set(expected))}"


def load(cookie, addr=0x4000_0000, weight=3, limit=100):
    return dict(opcode=D.CMD_LOAD, cookie=cookie, image_addr=addr, image_bytes=4096, weight=weight, limit=limit)


def command(opcode, handle, cookie):
    return dict(opcode=opcode, handle=handle, cookie=cookie)


def ok(opcode, handle=None):
    fields = {"opcode": opcode, "status": D.ST_OK, "error": 0}
    if handle is not None:
        fields["handle"] = handle
    return fields


def status(opcode, code):
    return {"opcode": opcode, "status": code}


@cocotb.test(timeout_time=400, timeout_unit="us")
async def command_rules(dut):
    """LOAD, RUN, UNLOAD and ABORT in ring order with the handle rules."""
    bench = HostqBench(dut, seed=2)
    await bench.start()
    bench.load_failures[0x4000_8000] = (D.ERR_BAD_SUCCESSOR, 17)
    bench.held_runs = {1}
    expected = {}

    dut._log.info("loading three schedules, one failing")
    await bench.submit([load(0x100), load(0x101), load(0x102, addr=0x4000_8000), load(0x103)])
    expected[0x100] = ok(D.CMD_LOAD, 0)
    expected[0x101] = ok(D.CMD_LOAD, 1)
    expected[0x102] = {"opcode": D.CMD_LOAD, "status": D.ST_LOAD_FAILED, "error": D.ERR_BAD_SUCCESSOR, "detail": 17}
    expected[0x103] = ok(D.CMD_LOAD, 2)
    await bench.wait_completions(4)
    assert [load[0] for load in bench.loads] == [0, 1, 2, 2]

    dut._log.info("runs, busy and bad handles")
    await bench.submit(
        [
            command(D.CMD_RUN, 0, 0x200),
            command(D.CMD_RUN, 1, 0x201),
            command(D.CMD_RUN, 1, 0x202),
            command(D.CMD_UNLOAD, 1, 0x203),
            command(D.CMD_RUN, 5, 0x204),
            command(D.CMD_RUN, 100, 0x205),
            command(D.CMD_UNLOAD, 7, 0x206),
            command(9, 0, 0x207),
            command(D.CMD_ABORT, 3, 0x208),
            command(D.CMD_ABORT, 2, 0x209),
        ]
    )
    expected[0x200] = ok(D.CMD_RUN, 0)
    expected[0x202] = status(D.CMD_RUN, D.ST_BUSY)
    expected[0x203] = status(D.CMD_UNLOAD, D.ST_BUSY)
    expected[0x204] = status(D.CMD_RUN, D.ST_BAD_HANDLE)
    expected[0x205] = status(D.CMD_RUN, D.ST_BAD_HANDLE)
    expected[0x206] = status(D.CMD_UNLOAD, D.ST_BAD_HANDLE)
    expected[0x207] = status(9, D.ST_BAD_COMMAND)
    expected[0x208] = status(D.CMD_ABORT, D.ST_BAD_HANDLE)
    expected[0x209] = ok(D.CMD_ABORT, 2)
    await bench.wait_completions(4 + 9)
    assert bench.aborts == [], "ABORT of an idle handle must not abort"

    dut._log.info("host abort of a running schedule")
    await bench.submit([command(D.CMD_ABORT, 1, 0x300)])
    expected[0x300] = ok(D.CMD_ABORT, 1)
    expected[0x201] = {"opcode": D.CMD_RUN, "status": D.ST_ABORTED, "error": D.ERR_HOST_ABORT, "handle": 1}
    await bench.wait_completions(4 + 9 + 2)
    assert bench.aborts == [1]

    dut._log.info("unload, then the freed handle is reused")
    await bench.submit([command(D.CMD_UNLOAD, 1, 0x400), command(D.CMD_RUN, 1, 0x401)])
    expected[0x400] = ok(D.CMD_UNLOAD, 1)
    expected[0x401] = status(D.CMD_RUN, D.ST_BAD_HANDLE)
    await bench.wait_completions(17)
    await bench.submit([load(0x500, weight=9, limit=4095)])
    expected[0x500] = ok(D.CMD_LOAD, 1)
    await bench.wait_completions(18)
    assert bench.loads[-1][0] == 1
    await ClockCycles(dut.clk, 50)
    bench.check(expected)
    assert int(dut.hq_sq_head.value) == bench.sq_tail
    dut._log.info(f"{len(bench.completions)} completions matched")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def simultaneous_ends(dut):
    """Run ends, abort ends and a load end in one cycle, with the completion writer stalled."""
    bench = HostqBench(dut, seed=3)
    await bench.start()
    loads = [load(0x10 + index) for index in range(8)]
    await bench.submit(loads)
    await bench.wait_completions(8)
    bench.held_runs = set(range(8))
    await bench.submit([command(D.CMD_RUN, handle, 0x20 + handle) for handle in range(6)])
    await ClockCycles(dut.clk, 300)
    assert sorted(bench.runs_started) == list(range(6))

    dut._log.info("stalling writes and ending every run in two cycles")
    bench.write_stall = True
    await ClockCycles(dut.clk, 20)
    await FallingEdge(dut.clk)
    await bench.submit([load(0x30)])
    for handle in range(6):
        dut.rsv_run_done_valid.value = 0
    bench.run_done_queue.extend([[0, 5], [1, 3], [2, 1]])
    bench.abort_done_queue.extend([[0, 4, D.ERR_AXI_READ], [1, 2, D.ERR_RUN_TIMEOUT], [2, 0, D.ERR_TRANSPORT]])
    await ClockCycles(dut.clk, 200)
    bench.write_stall = False
    expected = {0x10 + index: ok(D.CMD_LOAD, index) for index in range(8)}
    expected[0x30] = ok(D.CMD_LOAD, 8)
    for handle in (5, 3, 1):
        expected[0x20 + handle] = ok(D.CMD_RUN, handle)
    for handle, error in ((4, D.ERR_AXI_READ), (2, D.ERR_RUN_TIMEOUT), (0, D.ERR_TRANSPORT)):
        expected[0x20 + handle] = {"opcode": D.CMD_RUN, "status": D.ST_ABORTED, "error": error, "handle": handle}
    await bench.wait_completions(len(expected))
    await ClockCycles(dut.clk, 50)
    bench.check(expected)

    dut._log.info("reruns after out-of-order ends")
    bench.held_runs = set()
    await bench.submit([command(D.CMD_RUN, handle, 0x40 + handle) for handle in (0, 2, 4)])
    for handle in (0, 2, 4):
        expected[0x40 + handle] = ok(D.CMD_RUN, handle)
    await bench.wait_completions(len(expected))
    bench.check(expected)

    dut._log.info("abort ends that lose to the run end are not counted")
    bench.held_runs = {6, 7}
    await bench.submit([command(D.CMD_RUN, handle, 0x40 + handle) for handle in (6, 7)])
    await ClockCycles(dut.clk, 100)
    assert sorted(bench.runs_started[-2:]) == [6, 7]
    bench.run_done_queue.extend([[0, 7], [0, 6]])
    bench.abort_done_queue.extend([[0, 7, D.ERR_HOST_ABORT], [4, 6, D.ERR_HOST_ABORT]])
    for handle in (6, 7):
        expected[0x40 + handle] = ok(D.CMD_RUN, handle)
    await bench.wait_completions(len(expected))
    await ClockCycles(dut.clk, 50)
    bench.check(expected)
    assert bench.abort_count == 3, f"abort counter {bench.abort_count}, expected 3"


@cocotb.test(timeout_time=400, timeout_unit="us")
async def run_end_behind_abort(dut):
    """A run end that arrives after the abort was taken: the drain end closes the run, and the handle is busy until then."""
    bench = HostqBench(dut, seed=8)
    await bench.start()
    await bench.submit([load(0x10)])
    await bench.wait_completions(1)
    expected = {0x10: ok(D.CMD_LOAD, 0)}

    dut._log.info("ABORT taken one cycle before the run end, drain of 300 cycles")
    bench.held_runs = {0}
    bench.abort_delay = (300, 301)
    bench.run_end_behind_abort = {0}
    await bench.submit([command(D.CMD_RUN, 0, 0x20)])
    for _ in range(200):
        if bench.runs_started:
            break
        await RisingEdge(dut.clk)
    assert bench.runs_started == [0], "the run never started"
    await bench.submit([command(D.CMD_ABORT, 0, 0x21)])
    await ClockCycles(dut.clk, 100)
    assert bench.aborts == [0], f"aborts taken {bench.aborts}"
    assert bench.ends_while_aborting == [0], "the run end did not arrive while the handle aborted"
    assert 0 in bench.aborting, "the drain ended too early for the case"

    dut._log.info("RUN while the drain goes on")
    await bench.submit([command(D.CMD_RUN, 0, 0x22)])
    expected[0x20] = {"opcode": D.CMD_RUN, "status": D.ST_ABORTED, "error": D.ERR_HOST_ABORT, "handle": 0}
    expected[0x21] = ok(D.CMD_ABORT, 0)
    expected[0x22] = status(D.CMD_RUN, D.ST_BUSY)
    await bench.wait_completions(4)
    assert not bench.aborting, "the RUN completed before its drain ended"

    dut._log.info("rerun after the drain")
    bench.held_runs = set()
    await bench.submit([command(D.CMD_RUN, 0, 0x23)])
    expected[0x23] = ok(D.CMD_RUN, 0)
    await bench.wait_completions(5)
    await ClockCycles(dut.clk, 50)
    bench.check(expected)
    assert bench.runs_started == [0, 0], f"runs started {bench.runs_started}"
    assert bench.abort_count == 1, f"abort counter {bench.abort_count}, expected 1"
    assert bench.finish_count == 1, f"finished-run counter {bench.finish_count}, expected 1"


@cocotb.test(timeout_time=800, timeout_unit="us")
async def ring_wrap(dut):
    """Small rings wrap many times; the phase bit flips on every pass."""
    bench = HostqBench(dut, seed=4, sq_log2=3, cq_log2=2)
    await bench.start()
    expected = {}
    cookie = 0x1000
    rng = random.Random(5)
    for batch in range(12):
        commands = []
        for _ in range(rng.randrange(1, 8)):
            commands.append(command(rng.choice((7, 0, 200)), 0, cookie))
            expected[cookie] = status(commands[-1]["opcode"], D.ST_BAD_COMMAND)
            cookie += 1
        await bench.submit(commands)
        await bench.wait_completions(len(expected))
    await ClockCycles(dut.clk, 20)
    bench.check(expected)
    cookies = [entry["cookie"] for entry in bench.completions]
    assert cookies == sorted(cookies), "immediate completions out of ring order"
    assert len(expected) > 3 * 8, "ring did not wrap several times"
    assert int(dut.hq_cq_tail.value) == bench.cq_head
    odd_starts = [addr for addr, length in bench.rd_requests if length % 128]
    dut._log.info(f"{len(expected)} commands, {len(bench.rd_requests)} reads, {len(odd_starts)} with a half beat")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def completion_ring_full(dut):
    """The writer stops at a full ring and resumes when CQ_HEAD moves."""
    bench = HostqBench(dut, seed=5, cq_log2=2)
    await bench.start()
    bench.consume = False
    commands = [command(0, 0, 0x50 + index) for index in range(10)]
    await bench.submit(commands)
    await ClockCycles(dut.clk, 600)
    written = [decode_completion(bench.mem.read(CQ_BASE + slot * 32, 32)) for slot in range(4)]
    assert [entry["phase"] for entry in written] == [1, 1, 1, 0], written
    assert [entry["cookie"] for entry in written[:3]] == [0x50, 0x51, 0x52]
    assert int(dut.hq_cq_tail.value) == 3
    dut._log.info("ring full at three entries; consuming")
    bench.consume = True
    await bench.wait_completions(10)
    bench.check({0x50 + index: status(0, D.ST_BAD_COMMAND) for index in range(10)})


@cocotb.test(timeout_time=400, timeout_unit="us")
async def interrupt_coalescing(dut):
    """Interrupts by timer and by completion count, none while disabled."""
    bench = HostqBench(dut, seed=6)
    await bench.start()

    dut._log.info("threshold 100, timer 150 cycles")
    dut.csr_irq_count.value = 100
    dut.csr_irq_timer.value = 150
    dut.csr_irq_data.value = 0x7777
    dut.csr_irq_enable.value = 1
    await bench.submit([command(0, 0, 0x70), command(0, 0, 0x71)])
    await bench.wait_completions(2)
    await ClockCycles(dut.clk, 300)
    assert len(bench.irq_writes) == 1, bench.irq_writes
    assert bench.irq_writes[0][0] == 0x7777
    delay = bench.irq_cycles[0] - bench.done_cycles[0]
    assert 150 <= delay <= 150 + 40, f"timer interrupt {delay} cycles after the first completion"
    dut._log.info(f"timer interrupt request {delay} cycles after the first completion")

    dut._log.info("threshold 4, no timer")
    dut.csr_irq_count.value = 4
    dut.csr_irq_timer.value = 0
    dut.csr_irq_data.value = 0xC0DE0001
    await bench.submit([command(0, 0, 0x60 + index) for index in range(8)])
    await bench.wait_completions(10)
    await ClockCycles(dut.clk, 100)
    # An interrupt covers at least the threshold, and fewer than the
    # threshold stay unreported at the end.
    count_irqs = bench.irq_writes[1:]
    assert 1 <= len(count_irqs) <= 2, bench.irq_writes
    assert all(data == 0xC0DE0001 for data, _ in count_irqs)
    assert count_irqs[0][1] >= 2 + 4
    assert bench.done_count == 10 and bench.done_count - count_irqs[-1][1] < 4, bench.irq_writes

    dut._log.info("no interrupt while disabled")
    irq_count = len(bench.irq_writes)
    dut.csr_irq_enable.value = 0
    dut.csr_irq_count.value = 1
    await bench.submit([command(0, 0, 0x72)])
    await bench.wait_completions(11)
    await ClockCycles(dut.clk, 400)
    assert len(bench.irq_writes) == irq_count

    dut._log.info("completions while disabled are not carried over")
    dut.csr_irq_enable.value = 1
    await ClockCycles(dut.clk, 200)
    assert len(bench.irq_writes) == irq_count, "interrupt for completions written while disabled"
    await bench.submit([command(0, 0, 0x73)])
    await bench.wait_completions(12)
    await ClockCycles(dut.clk, 100)
    assert len(bench.irq_writes) == irq_count + 1, bench.irq_writes
    assert bench.irq_cycles[-1] > bench.done_cycles[-1], "interrupt before the completion it reports"
    expected = {0x60 + index: status(0, D.ST_BAD_COMMAND) for index in range(8)}
    expected.update({cookie: status(0, D.ST_BAD_COMMAND) for cookie in (0x70, 0x71, 0x72, 0x73)})
    bench.check(expected)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def timer_behind_slow_entries(dut):
    """A timer window that opens while a count message is owed expires with four entry writes awaiting slow responses."""
    bench = HostqBench(dut, seed=19)
    await bench.start()
    latency = 640
    timer = 1000
    threshold = 3
    bench.write_done_delay = (latency, latency + 1)
    dut.csr_irq_count.value = threshold
    dut.csr_irq_timer.value = timer
    dut.csr_irq_enable.value = 1

    dut._log.info("count message held by a write stall until the fourth response opens a timer window")
    await bench.submit([command(0, 0, 0x80 + index) for index in range(4)])
    await bench.wait_answered(2)
    bench.write_stall = True
    opened = await bench.wait_answered(4)
    await ClockCycles(dut.clk, 4)
    assert not bench.irq_cycles, f"count message requested at {bench.irq_cycles}, before the fourth response at {opened}"
    bench.write_stall = False

    # Wait for the count message's response, so only entry writes are in flight at the expiry
    for _ in range(2 * latency):
        if bench.irq_answers:
            break
        await RisingEdge(dut.clk)
    assert bench.irq_answers, "the count message was never answered"

    dut._log.info("four entries written before the timer expires")
    await bench.submit([command(0, 0, 0x90 + index) for index in range(4)])
    await bench.wait_answered(8)
    await bench.wait_completions(8)
    await ClockCycles(dut.clk, timer + 200)

    # Check that the case reached the slow writes
    expiry = opened + timer
    writes = bench.cq_write_cycles[4:8]
    answers = bench.done_cycles[4:8]
    spanning = [write for write, answer in zip(writes, answers) if write < expiry < answer]
    assert len(spanning) == 4, f"entries written at {writes} and answered at {answers} do not span the expiry at {expiry}"

    assert len(bench.irq_cycles) >= 2, f"messages requested at {bench.irq_cycles}"
    delay = bench.irq_cycles[1] - opened
    dut._log.info(f"timer message requested {delay} cycles after its window opened, IRQ_TIMER {timer}")
    assert timer <= delay <= timer + 40, f"timer message requested {delay} cycles after its window opened, IRQ_TIMER {timer}"

    # Compare every message with the coalescing rules
    until = bench.cycle
    timelines = InterruptCoalescing(threshold, timer).timelines(bench.done_cycles, until=until)
    due = match_timeline(timelines, bench.irq_cycles, 64, until=until, answered=bench.irq_answers)
    assert due is not None, f"messages at {bench.irq_cycles} for responses at {bench.done_cycles} follow no allowed timeline {timelines[:4]}"
    dut._log.info(f"messages at {bench.irq_cycles}, due at {due}")
    bench.check({cookie: status(0, D.ST_BAD_COMMAND) for cookie in [0x80 + index for index in range(4)] + [0x90 + index for index in range(4)]})


@cocotb.test(timeout_time=400, timeout_unit="us")
async def ring_read_error(dut):
    """A submission read error is fatal, stops the fetch and sends an interrupt."""
    bench = HostqBench(dut, seed=7, sq_log2=6)
    await bench.start()
    dut.csr_irq_enable.value = 1
    dut.csr_irq_count.value = 50
    await bench.submit([command(0, 0, 0x80 + index) for index in range(4)])
    await bench.wait_completions(4)
    bench.read_errors.append((SQ_BASE + 4 * 64, SQ_BASE + 64 * 64))
    await bench.submit([command(0, 0, 0x90 + index) for index in range(6)])
    await ClockCycles(dut.clk, 300)
    assert int(dut.hq_fatal.value) == 1
    assert int(dut.hq_fatal_cause.value) == D.FATAL_SQ_READ
    assert len(bench.irq_writes) == 1, bench.irq_writes
    reads = len(bench.rd_requests)
    await bench.submit([command(0, 0, 0xA0)])
    await ClockCycles(dut.clk, 300)
    assert len(bench.rd_requests) == reads, "fetch continued after a fatal error"
    bench.check({0x80 + index: status(0, D.ST_BAD_COMMAND) for index in range(4)})


async def _run_ends_after_fatal(dut, cause, seed):
    """Raise the fatal error of `cause` under three held runs, then end the runs."""
    bench = HostqBench(dut, seed=seed)
    await bench.start()
    await bench.submit([load(0x10 + handle) for handle in range(3)])
    await bench.wait_completions(3)
    expected = {0x10 + handle: ok(D.CMD_LOAD, handle) for handle in range(3)}

    dut._log.info("three runs held open")
    bench.held_runs = {0, 1, 2}
    await bench.submit([command(D.CMD_RUN, handle, 0x20 + handle) for handle in range(3)])
    for _ in range(400):
        if len(bench.runs_started) == 3:
            break
        await RisingEdge(dut.clk)
    assert sorted(bench.runs_started) == [0, 1, 2], f"runs started {bench.runs_started}"

    # Fail the next entry's read, the next completion's write or the interrupt write
    dut._log.info(f"raising fatal cause {cause}")
    if cause == D.FATAL_SQ_READ:
        line = SQ_BASE + bench.sq_tail * 64 // BEAT * BEAT
        bench.read_errors.append((line, line + BEAT))
    elif cause == D.FATAL_CQ_WRITE:
        line = CQ_BASE + bench.cq_head * 32 // BEAT * BEAT
        bench.write_errors.append((line, line + BEAT))
    else:
        bench.write_errors.append((IRQ_ADDR // BEAT * BEAT, IRQ_ADDR // BEAT * BEAT + BEAT))
        dut.csr_irq_count.value = 1
        dut.csr_irq_enable.value = 1
        expected[0x30] = status(0, D.ST_BAD_COMMAND)
    await bench.submit([command(0, 0, 0x30)])
    for _ in range(2000):
        if int(dut.hq_fatal.value):
            break
        await RisingEdge(dut.clk)
    assert int(dut.hq_fatal.value) == 1, "no fatal error"
    assert int(dut.hq_fatal_cause.value) == cause, f"FATAL_CAUSE {int(dut.hq_fatal_cause.value)}, expected {cause}"

    # Let writes already issued finish before taking the marks
    await ClockCycles(dut.clk, 100)
    mark = bench.cycle
    tail = int(dut.hq_cq_tail.value)
    written = bench.done_count

    dut._log.info("ending the runs: two finish, one aborts")
    bench.run_done_queue.extend([[5, 0], [60, 2]])
    bench.abort_done_queue.append([30, 1, D.ERR_AXI_READ])
    await ClockCycles(dut.clk, 600)

    late = [cycle for cycle in bench.cq_write_cycles if cycle >= mark]
    assert not late, f"completions written after fatal cause {cause} at cycles {late}"
    assert int(dut.hq_cq_tail.value) == tail, f"CQ_TAIL moved from {tail} to {int(dut.hq_cq_tail.value)}"
    assert bench.done_count == written, f"completion counter moved from {written} to {bench.done_count}"
    assert bench.finish_count == 2, f"finished-run counter {bench.finish_count}, expected 2"
    assert bench.abort_count == 1, f"abort counter {bench.abort_count}, expected 1"
    running = int(dut.handle_running.value)
    assert running == 0, f"handles {running:#x} still RUNNING after their runs ended"
    assert not bench.violations, bench.violations[:5]
    got = {entry["cookie"]: entry for entry in bench.completions}
    assert sorted(got) == sorted(expected), f"completions {sorted(got)}, expected {sorted(expected)}"
    for cookie, fields in expected.items():
        for name, value in fields.items():
            assert got[cookie][name] == value, f"cookie {cookie:#x}: {name} {got[cookie][name]}, expected {value}"
    dut._log.info(f"cause {cause}: no completion written, counters and handle states moved")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def run_ends_after_sq_read_error(dut):
    """Runs that end after a submission read error write no completion, and leave RUNNING."""
    await _run_ends_after_fatal(dut, D.FATAL_SQ_READ, seed=9)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def run_ends_after_cq_write_error(dut):
    """Runs that end after a completion write error write no completion, and leave RUNNING."""
    await _run_ends_after_fatal(dut, D.FATAL_CQ_WRITE, seed=10)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def run_ends_after_irq_write_error(dut):
    """Runs that end after an interrupt write error write no completion, and leave RUNNING."""
    await _run_ends_after_fatal(dut, D.FATAL_IRQ_WRITE, seed=11)


async def _wait_fatal(bench, limit=2000):
    """Cycle at which FATAL is first seen."""
    for _ in range(limit):
        if int(bench.dut.hq_fatal.value):
            return bench.cycle
        await RisingEdge(bench.dut.clk)
    raise AssertionError("no fatal error")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def fetched_commands_after_fatal(dut):
    """Commands read from the ring but not yet taken at a fatal error are never taken, and SQ_HEAD stays."""
    bench = HostqBench(dut, seed=12)
    await bench.start()
    await bench.submit([load(0x10), load(0x11)])
    await bench.wait_completions(2)

    dut._log.info("RUN 0 held at the resolver, RUN 1 and a bad command fetched behind it")
    bench.held_runs = {0, 1}
    bench.run_accept = False
    await bench.submit([command(D.CMD_RUN, 0, 0x20), command(D.CMD_RUN, 1, 0x21), command(7, 0, 0x22)])
    await ClockCycles(dut.clk, 300)
    head = int(dut.hq_sq_head.value)
    assert head == 3, f"SQ_HEAD {head} with RUN 0 held, expected 3"
    assert bench.command_count == 3, f"command counter {bench.command_count}, expected 3"
    last = SQ_BASE + (bench.sq_tail - 1) * 64
    assert any(addr <= last < addr + length for addr, length in bench.rd_requests), "the commands behind RUN 0 were not read"

    dut._log.info("submission read error on the next entry")
    line = SQ_BASE + bench.sq_tail * 64 // BEAT * BEAT
    bench.read_errors.append((line, line + BEAT))
    await bench.submit([command(7, 0, 0x23)])
    await _wait_fatal(bench)
    assert int(dut.hq_fatal_cause.value) == D.FATAL_SQ_READ

    dut._log.info("resolver takes the held RUN")
    bench.run_accept = True
    await ClockCycles(dut.clk, 400)
    assert bench.runs_started == [0], f"runs started {bench.runs_started}, expected only RUN 0, taken before the error"
    head = int(dut.hq_sq_head.value)
    assert head == 3, f"SQ_HEAD {head} after the error, expected 3, past the last command taken"
    assert bench.command_count == 3, f"command counter {bench.command_count}, expected 3"
    bench.check({0x10: ok(D.CMD_LOAD, 0), 0x11: ok(D.CMD_LOAD, 1)})


async def _late_response_after_fatal(bench, cause):
    """Raise `cause` while a good completion write waits for its response; return the fatal cycle."""
    dut = bench.dut
    if cause == D.FATAL_SQ_READ:
        bench.write_done_delay = (300, 301)
        await bench.submit([command(7, 0, 0x41)])
        while len(bench.cq_write_cycles) < 2:
            await RisingEdge(dut.clk)
        line = SQ_BASE + bench.sq_tail * 64 // BEAT * BEAT
        bench.read_errors.append((line, line + BEAT))
        await bench.submit([command(7, 0, 0x42)])
    else:
        bench.write_done_delay = (100, 101)
        slot = CQ_BASE + bench.cq_head * 32
        bench.write_errors.append((slot, slot + 32))
        await bench.submit([command(7, 0, 0x51), command(7, 0, 0x52)])
    fatal_cycle = await _wait_fatal(bench)
    assert int(dut.hq_fatal_cause.value) == cause
    return fatal_cycle


@cocotb.test(timeout_time=400, timeout_unit="us")
async def late_response_after_sq_error(dut):
    """A completion answered after a submission read error adds no interrupt by count to the forced one."""
    bench = HostqBench(dut, seed=13)
    await bench.start()
    dut.csr_irq_count.value = 1
    dut.csr_irq_enable.value = 1
    await bench.submit([command(7, 0, 0x40)])
    await bench.wait_completions(1)
    await ClockCycles(dut.clk, 100)
    assert len(bench.irq_cycles) == 1, f"interrupts at {bench.irq_cycles}, expected one for the first completion"

    dut._log.info("completion response held 300 cycles, then a submission read error")
    fatal_cycle = await _late_response_after_fatal(bench, D.FATAL_SQ_READ)
    await ClockCycles(dut.clk, 1200)
    late = [cycle for cycle, _, _ in bench.cq_responses if cycle > fatal_cycle]
    assert len(late) == 1, f"responses at {bench.cq_responses}, error at {fatal_cycle}"
    assert bench.done_count == 1, f"completion counter {bench.done_count}, the late response must not count"
    assert int(dut.hq_cq_tail.value) == 1, f"CQ_TAIL {int(dut.hq_cq_tail.value)} moved over the late response"
    after = [cycle for cycle in bench.irq_cycles if cycle >= fatal_cycle - 1]
    assert len(after) == 1, f"interrupt requests at {after} after the error at {fatal_cycle}, expected only the forced one"
    assert not bench.violations, bench.violations[:5]


@cocotb.test(timeout_time=400, timeout_unit="us")
async def late_response_after_cq_error(dut):
    """A completion answered after a completion write error adds no interrupt by timer to the forced one."""
    bench = HostqBench(dut, seed=14)
    await bench.start()
    dut.csr_irq_count.value = 100
    dut.csr_irq_timer.value = 50
    dut.csr_irq_enable.value = 1

    dut._log.info("first of two completion writes fails, the second is answered after it")
    fatal_cycle = await _late_response_after_fatal(bench, D.FATAL_CQ_WRITE)
    await ClockCycles(dut.clk, 1000)
    late = [cycle for cycle, _, error in bench.cq_responses if cycle > fatal_cycle and not error]
    assert len(late) == 1, f"responses at {bench.cq_responses}, error at {fatal_cycle}"
    assert bench.done_count == 0, f"completion counter {bench.done_count}, the late response must not count"
    assert int(dut.hq_cq_tail.value) == 0, f"CQ_TAIL {int(dut.hq_cq_tail.value)} moved over the failed entry"
    after = [cycle for cycle in bench.irq_cycles if cycle >= fatal_cycle - 1]
    assert len(after) == 1, f"interrupt requests at {after} after the error at {fatal_cycle}, expected only the forced one"
    assert not bench.violations, bench.violations[:5]


@cocotb.test(timeout_time=400, timeout_unit="us")
async def run_behind_load(dut):
    """A RUN right behind the LOAD of its handle waits for the LOAD to complete, then runs."""
    bench = HostqBench(dut, seed=15)
    await bench.start()
    await bench.submit([load(0x10), command(D.CMD_RUN, 0, 0x11)])
    await bench.wait_completions(2)
    await ClockCycles(dut.clk, 50)
    bench.check({0x10: ok(D.CMD_LOAD, 0), 0x11: ok(D.CMD_RUN, 0)})
    cookies = [entry["cookie"] for entry in bench.completions]
    assert cookies == [0x10, 0x11], f"completions in order {[hex(cookie) for cookie in cookies]}"


@cocotb.test(timeout_time=400, timeout_unit="us")
async def failed_completion_write(dut):
    """CQ_TAIL stops at a completion whose write fails, and no response behind it moves it or the counter."""
    bench = HostqBench(dut, seed=16)
    await bench.start()
    await bench.submit([command(7, 0, 0x60 + index) for index in range(2)])
    await bench.wait_completions(2)
    await ClockCycles(dut.clk, 50)
    assert int(dut.hq_cq_tail.value) == 2 and bench.done_count == 2

    dut._log.info("four completion writes outstanding, the second fails")
    bench.write_done_delay = (200, 201)
    slot = CQ_BASE + 3 * 32
    bench.write_errors.append((slot, slot + 32))
    await bench.submit([command(7, 0, 0x70 + index) for index in range(4)])
    fatal_cycle = await _wait_fatal(bench)
    assert int(dut.hq_fatal_cause.value) == D.FATAL_CQ_WRITE
    await ClockCycles(dut.clk, 400)
    dut._log.info(f"responses {bench.cq_responses}, fatal at {fatal_cycle}")
    behind = [(cycle, entry) for cycle, entry, error in bench.cq_responses if cycle > fatal_cycle and not error]
    assert len(behind) >= 1, f"no OKAY response arrived behind the failed write: {bench.cq_responses}"
    tail = int(dut.hq_cq_tail.value)
    assert tail == 3, f"CQ_TAIL {tail}, expected 3, pointing at the failed entry"
    assert bench.done_count == 3, f"completion counter {bench.done_count}, expected 3"

    dut._log.info("entries behind the failed one may be in memory, but past CQ_TAIL")
    for _, entry in behind:
        assert entry > tail, f"entry {entry} answered after the error is not past CQ_TAIL {tail}"
        raw = decode_completion(bench.mem.read(CQ_BASE + entry * 32, 32))
        assert raw["phase"] == 1 and raw["cookie"] in (0x72, 0x73), f"entry {entry}: {raw}"
    assert not bench.violations, bench.violations[:5]


@cocotb.test(timeout_time=400, timeout_unit="us")
async def responses_after_fatal(dut):
    """After a submission read error, outstanding completion writes neither move CQ_TAIL nor the counter,
    and an error among their responses leaves FATAL_CAUSE alone."""
    bench = HostqBench(dut, seed=17)
    await bench.start()
    bench.write_done_delay = (300, 301)
    slot = CQ_BASE + 1 * 32
    bench.write_errors.append((slot, slot + 32))

    dut._log.info("three completions written, their responses held, then a read error")
    await bench.submit([command(7, 0, 0x80 + index) for index in range(3)])
    while len(bench.cq_write_cycles) < 3:
        await RisingEdge(dut.clk)
    line = SQ_BASE + bench.sq_tail * 64 // BEAT * BEAT
    bench.read_errors.append((line, line + BEAT))
    await bench.submit([command(7, 0, 0x90)])
    fatal_cycle = await _wait_fatal(bench)
    assert int(dut.hq_fatal_cause.value) == D.FATAL_SQ_READ
    assert not bench.cq_responses, f"a response arrived before the error: {bench.cq_responses}"

    await ClockCycles(dut.clk, 500)
    assert len(bench.cq_responses) == 3, f"responses {bench.cq_responses}"
    assert all(cycle > fatal_cycle for cycle, _, _ in bench.cq_responses)
    assert int(dut.hq_fatal_cause.value) == D.FATAL_SQ_READ, "a later error response changed FATAL_CAUSE"
    assert int(dut.hq_cq_tail.value) == 0, f"CQ_TAIL {int(dut.hq_cq_tail.value)} moved after the error"
    assert bench.done_count == 0, f"completion counter {bench.done_count} moved after the error"
    assert not bench.violations, bench.violations[:5]


@cocotb.test(timeout_time=400, timeout_unit="us")
async def enable_cleared(dut):
    """Nothing is taken while CONTROL.ENABLE is clear. Commands already read wait and are taken in order,
    without a second read, once it is set again."""
    bench = HostqBench(dut, seed=18)
    await bench.start()
    await bench.submit([load(0x10), load(0x11)])
    await bench.wait_completions(2)

    dut._log.info("RUN 0 held at the resolver, four commands read behind it")
    bench.held_runs = {0, 1}
    bench.run_accept = False
    await bench.submit([command(D.CMD_RUN, 0, 0x20), command(D.CMD_RUN, 1, 0x21), command(7, 0, 0x22),
                        command(D.CMD_RUN, 5, 0x23), command(7, 0, 0x24)])
    await ClockCycles(dut.clk, 300)
    last = SQ_BASE + (bench.sq_tail - 1) * 64
    assert any(addr <= last < addr + length for addr, length in bench.rd_requests), "the commands were not read"
    head = int(dut.hq_sq_head.value)
    assert head == 3 and bench.command_count == 3, f"SQ_HEAD {head}, {bench.command_count} commands taken"

    dut._log.info("ENABLE cleared, then the resolver takes RUN 0")
    await FallingEdge(dut.clk)
    dut.csr_enable.value = 0
    reads = len(bench.rd_requests)
    bench.run_accept = True
    await ClockCycles(dut.clk, 400)
    assert bench.runs_started == [0], f"runs started {bench.runs_started}, expected only RUN 0"
    assert int(dut.hq_sq_head.value) == 3 and bench.command_count == 3, "a command was taken with ENABLE clear"
    assert len(bench.completions) == 2, "a completion of a command behind RUN 0 was written"

    dut._log.info("a command submitted while ENABLE is clear is not read")
    await bench.submit([command(7, 0, 0x25)])
    await ClockCycles(dut.clk, 200)
    assert len(bench.rd_requests) == reads, "the ring was read with ENABLE clear"
    assert bench.command_count == 3

    dut._log.info("ENABLE set again")
    await FallingEdge(dut.clk)
    dut.csr_enable.value = 1
    await ClockCycles(dut.clk, 600)
    assert bench.runs_started == [0, 1], f"runs started {bench.runs_started}"
    assert bench.command_count == 8 and int(dut.hq_sq_head.value) == 8
    repeated = [(addr, length) for addr, length in bench.rd_requests[reads:] if addr < SQ_BASE + 7 * 64 // BEAT * BEAT]
    assert not repeated, f"entries read again: {repeated}"
    bench.run_done_queue.extend([[5, 0], [9, 1]])
    await bench.wait_completions(8)
    await ClockCycles(dut.clk, 50)
    cookies = [entry["cookie"] for entry in bench.completions[2:]]
    dut._log.info(f"completions after the hold: {[hex(cookie) for cookie in cookies]}")
    bench.check({
        0x10: ok(D.CMD_LOAD, 0), 0x11: ok(D.CMD_LOAD, 1), 0x20: ok(D.CMD_RUN, 0), 0x21: ok(D.CMD_RUN, 1),
        0x22: status(7, D.ST_BAD_COMMAND), 0x23: status(D.CMD_RUN, D.ST_BAD_HANDLE),
        0x24: status(7, D.ST_BAD_COMMAND), 0x25: status(7, D.ST_BAD_COMMAND),
    })
    order = [cookie for cookie in cookies if cookie in (0x22, 0x23, 0x24, 0x25)]
    assert order == [0x22, 0x23, 0x24, 0x25], f"commands taken out of order: {[hex(c) for c in order]}"
