"""Engine model: registers, handles and commands."""

from dataclasses import dataclass

from mdo_defs import D, error_name, status_name

from .loader import ImageLoader, LoadContext, LoadError
from .memory import SparseBytes
from .operations import OperationEngines
from .reduce import Reducer
from .resolver import execute_run

# Register reset values and the bits that read back what was written
REGISTERS = {
    D.REG_ID: (D.ID_VALUE, None),
    D.REG_VERSION: (None, None),
    D.REG_STATUS: (None, None),
    D.REG_CONTROL: (0, 0x1),
    D.REG_INCARNATION: (0, 0xF),
    D.REG_FATAL_CAUSE: (0, None),
    D.REG_SQ_BASE_LO: (0, 0xFFFFF000),
    D.REG_SQ_BASE_HI: (0, 0xFFFFFFFF),
    D.REG_SQ_SIZE: (0, 0xF),
    D.REG_SQ_TAIL: (0, 0xFFFF),
    D.REG_SQ_HEAD: (0, None),
    D.REG_CQ_BASE_LO: (0, 0xFFFFF000),
    D.REG_CQ_BASE_HI: (0, 0xFFFFFFFF),
    D.REG_CQ_SIZE: (0, 0xF),
    D.REG_CQ_HEAD: (0, 0xFFFF),
    D.REG_CQ_TAIL: (0, None),
    D.REG_IRQ_ADDR_LO: (0, 0xFFFFFFFC),
    D.REG_IRQ_ADDR_HI: (0, 0xFFFFFFFF),
    D.REG_IRQ_DATA: (0, 0xFFFFFFFF),
    D.REG_IRQ_CTRL: (0, 0xFF01),
    D.REG_IRQ_TIMER: (0, 0xFFFFFF),
    D.REG_CTL_CREDITS: (0, 0x1FF),
    D.REG_BULK_CREDITS: (0, 0x1FF),
    D.REG_WR_TIMEOUT: (0, 0xFFFFFFFF),
    D.REG_RUN_TIMEOUT: (0, 0xFFFFFFFF),
    D.REG_SCRATCH_BASE_LO: (0, 0xFFFFFF80),
    D.REG_SCRATCH_BASE_HI: (0, 0xFFFFFFFF),
    D.REG_SCRATCH_SLICE: (0, 0xFFFFFF80),
    D.REG_COMM_INDEX: (0, 0x3F),
    D.REG_COMM_SIZE_RANK: (0, 0xFFFFFFFF),
    D.REG_COMM_BASE: (0, 0x80003FFF),
    D.REG_COMM_CMD: (0, None),
    D.REG_RANKMAP_INDEX: (0, 0x3FFF),
    D.REG_RANKMAP_PEER: (0, 0xFFFF),
    D.REG_RANKMAP_CMD: (0, None),
    D.REG_COUNTER_SELECT: (0, 0x7),
    D.REG_COUNTER_LO: (0, None),
    D.REG_COUNTER_HI: (0, None),
}

FREE, LOADED, RUNNING, STALLED, ABORTING = "free", "loaded", "running", "stalled", "aborting"

# Runs of a handle are told apart modulo this count
RUN_NUMBERS = 256
# An abort that the caller knows is still draining
DRAINING = "draining"


class ModelAmbiguity(Exception):
    """The outcome depends on timing the specification leaves free."""


@dataclass
class Expect:
    """A predicted completion entry. None in a field means any value."""

    opcode: int
    status: int
    cookie: int
    handle: int = None
    error: int = 0
    detail: int = 0
    pending: bool = False

    def mismatches(self, cqe):
        problems = []
        for name in ("opcode", "status", "cookie", "handle", "error", "detail"):
            want = getattr(self, name)
            if want is not None and getattr(cqe, name) != want:
                problems.append(f"{name} {self._show(name, getattr(cqe, name))} != {self._show(name, want)}")
        return problems

    @staticmethod
    def _show(name, value):
        if name == "status":
            return status_name(value)
        if name == "error":
            return error_name(value)
        return str(value)

    def __str__(self):
        return (
            f"expect op {self.opcode} {status_name(self.status) if self.status is not None else '*'} cookie {self.cookie:#x} handle {self.handle} "
            f"error {error_name(self.error) if self.error is not None else '*'} detail {self.detail}"
        )


class Handle:
    def __init__(self):
        self.state = FREE
        self.schedule = None
        self.run_expect = None
        self.run = 0

    def next_run(self):
        self.run = (self.run + 1) % RUN_NUMBERS


class CoeModel:
    """Transaction-level model of the engine as software sees it.

    command() takes submission entries in ring order and returns the
    completion each one produces. A RUN whose graph finishes returns a
    pending OK; a RUN whose graph can never finish stays pending until an
    ABORT or the run timeout ends it. The caller reports every completion it
    has seen through retire(), which is when a handle leaves the running
    state in the model.
    """

    def __init__(self, variant=D.VARIANT_A):
        self.variant = variant
        self.memory = SparseBytes()
        self.read_faults = []
        self.write_faults = []
        self.reset()

    def reset(self):
        self.regs = {addr: value for addr, (value, _) in REGISTERS.items() if value is not None}
        self.regs[D.REG_VERSION] = D.VERSION_VALUE | (self.variant << 16)
        self.regs[D.REG_STATUS] = 1 << D.STATUS_READY_BIT | 1 << D.STATUS_XPORT_IDLE_BIT
        self.comms = {}
        self.rankmap = {}
        self.handles = [Handle() for _ in range(D.SCHED_COUNT)]
        self.free_vertex_blocks = D.BLOCK_COUNT
        self.free_edge_blocks = D.BLOCK_COUNT
        self.counters = [0] * D.COUNTER_COUNT
        self.pending = {}
        self.unknown = {}
        self.engines = OperationEngines(self.memory, Reducer(self.variant))
        self.engines.faults = (self.read_faults, self.write_faults)

    # Registers

    def reset_value(self, addr):
        if addr == D.REG_VERSION:
            return D.VERSION_VALUE | (self.variant << 16)
        return REGISTERS[addr][0]

    def write_reg(self, addr, value):
        if addr not in REGISTERS:
            return
        mask = REGISTERS[addr][1]
        if addr == D.REG_COMM_CMD and value & 3 == D.TABLE_CMD_WRITE:
            size_rank = self.regs[D.REG_COMM_SIZE_RANK]
            base = self.regs[D.REG_COMM_BASE]
            self.comms[self.regs[D.REG_COMM_INDEX]] = {
                "size": size_rank & 0xFFFF,
                "rank": size_rank >> 16,
                "base": base & 0x3FFF,
                "valid": bool(base >> D.COMM_BASE_VALID_BIT & 1),
            }
        elif addr == D.REG_COMM_CMD and value & 3 == D.TABLE_CMD_READ:
            entry = self.comms.get(self.regs[D.REG_COMM_INDEX])
            if entry is None:
                self.unknown = {D.REG_COMM_SIZE_RANK: 0xFFFFFFFF, D.REG_COMM_BASE: 0x3FFF}
                self.regs[D.REG_COMM_BASE] = 0
            else:
                self.unknown = {}
                self.regs[D.REG_COMM_SIZE_RANK] = entry["size"] | entry["rank"] << 16
                self.regs[D.REG_COMM_BASE] = entry["base"] | int(entry["valid"]) << D.COMM_BASE_VALID_BIT
        elif addr == D.REG_RANKMAP_CMD and value & 3 == D.TABLE_CMD_WRITE:
            self.rankmap[self.regs[D.REG_RANKMAP_INDEX]] = self.regs[D.REG_RANKMAP_PEER]
        elif addr == D.REG_RANKMAP_CMD and value & 3 == D.TABLE_CMD_READ:
            peer = self.rankmap.get(self.regs[D.REG_RANKMAP_INDEX])
            self.unknown = {D.REG_RANKMAP_PEER: 0xFFFF} if peer is None else {}
            self.regs[D.REG_RANKMAP_PEER] = peer or 0
        elif addr == D.REG_COUNTER_SELECT:
            self.regs[addr] = value & mask
        elif mask is not None:
            self.regs[addr] = value & mask

    def table_data(self, addr):
        """Expected value of a table data register after a read command, and the bits that are defined."""
        return self.regs[addr], 0xFFFFFFFF & ~self.unknown.get(addr, 0)

    def readback(self, addr, written):
        """Expected read of a RW register after writing `written`."""
        return written & REGISTERS[addr][1]

    def counter(self, index):
        return self.counters[index]

    # Commands

    def scratch_base(self):
        return self.regs[D.REG_SCRATCH_BASE_HI] << 32 | self.regs[D.REG_SCRATCH_BASE_LO]

    def command(self, command):
        """Take one submission entry; return its Expect."""
        self.counters[D.CNT_COMMANDS] += 1
        opcode = command.opcode
        if opcode == D.CMD_LOAD:
            expect = self._load(command)
        elif opcode == D.CMD_RUN:
            expect = self._run(command)
        elif opcode == D.CMD_UNLOAD:
            expect = self._unload(command)
        elif opcode == D.CMD_ABORT:
            expect = self._abort(command)
        else:
            expect = Expect(opcode & 0xFF, D.ST_BAD_COMMAND, command.cookie, handle=command.handle & 0xFF)
        self.pending[command.cookie] = expect
        return expect

    def _handle(self, command):
        if command.handle >= D.SCHED_COUNT:
            return None
        return self.handles[command.handle]

    def _load(self, command):
        expect = Expect(D.CMD_LOAD, D.ST_OK, command.cookie)
        free = [index for index, handle in enumerate(self.handles) if handle.state == FREE]
        if not free:
            expect.status = D.ST_NO_HANDLE
            expect.handle = 0
            return expect
        index = free[0]
        expect.handle = index
        ctx = LoadContext(
            variant=self.variant,
            handle=index,
            image_addr=command.image_addr,
            load_bytes=command.image_bytes,
            free_vertex_blocks=self.free_vertex_blocks,
            free_edge_blocks=self.free_edge_blocks,
            scratch_base=self.scratch_base(),
            scratch_slice=self.regs[D.REG_SCRATCH_SLICE],
            comms=dict(self.comms),
            rankmap=dict(self.rankmap),
        )
        try:
            schedule = ImageLoader(self.memory.read).load(ctx, self._fault(command))
        except LoadError as error:
            expect.status = D.ST_LOAD_FAILED
            expect.error = error.code
            expect.detail = error.detail
            return expect
        handle = self.handles[index]
        handle.state = LOADED
        handle.schedule = schedule
        self.free_vertex_blocks -= schedule.vertex_blocks
        self.free_edge_blocks -= schedule.edge_blocks
        return expect

    def _fault(self, command):
        """Image offset of the first 2 KB read window that meets a read fault."""
        start = command.image_addr
        end = start + command.image_bytes
        first = None
        for low, high in self.read_faults:
            if low < end and high > start:
                window = max(low, start) // 2048 * 2048
                offset = max(0, window - start)
                first = offset if first is None else min(first, offset)
        return first

    def _run(self, command):
        expect = Expect(D.CMD_RUN, D.ST_OK, command.cookie, handle=command.handle & 0xFF)
        handle = self._handle(command)
        if handle is None or handle.state == FREE:
            expect.status = D.ST_BAD_HANDLE
            return expect
        if handle.state in (STALLED, DRAINING):
            expect.status = D.ST_BUSY
            return expect
        if handle.state in (RUNNING, ABORTING):
            raise ModelAmbiguity(f"RUN of handle {command.handle} while its previous run or abort may be finishing")
        handle.next_run()
        result = execute_run(handle.schedule, command.handle, self.engines)
        expect.pending = True
        handle.run_expect = expect
        if result.error:
            handle.state = ABORTING
            expect.status = D.ST_ABORTED
            expect.error = result.error
        elif result.finished:
            handle.state = RUNNING
        elif self.regs[D.REG_RUN_TIMEOUT]:
            handle.state = ABORTING
            expect.status = D.ST_ABORTED
            expect.error = D.ERR_RUN_TIMEOUT
        else:
            handle.state = STALLED
        return expect

    def _unload(self, command):
        expect = Expect(D.CMD_UNLOAD, D.ST_OK, command.cookie, handle=command.handle & 0xFF)
        handle = self._handle(command)
        if handle is None or handle.state == FREE:
            expect.status = D.ST_BAD_HANDLE
        elif handle.state in (STALLED, DRAINING):
            expect.status = D.ST_BUSY
        elif handle.state in (RUNNING, ABORTING):
            raise ModelAmbiguity(f"UNLOAD of handle {command.handle} while its run or abort may be finishing")
        else:
            self.free_vertex_blocks += handle.schedule.vertex_blocks
            self.free_edge_blocks += handle.schedule.edge_blocks
            handle.state = FREE
            handle.schedule = None
        return expect

    def _abort(self, command):
        expect = Expect(D.CMD_ABORT, D.ST_OK, command.cookie, handle=command.handle & 0xFF)
        handle = self._handle(command)
        if handle is None or handle.state == FREE:
            expect.status = D.ST_BAD_HANDLE
        elif handle.state == STALLED:
            handle.state = ABORTING
            handle.run_expect.status = D.ST_ABORTED
            handle.run_expect.error = D.ERR_HOST_ABORT
        elif handle.state == RUNNING:
            raise ModelAmbiguity(f"ABORT of handle {command.handle} while its run may be finishing")
        return expect

    def retire(self, cookie, seen=None):
        """Account for a completion the testbench has seen; return its Expect.

        A RUN whose outcome the specification leaves to timing has status
        None, and the status of the completion seen decides the counters.
        """
        expect = self.pending.pop(cookie)
        self.counters[D.CNT_COMPLETIONS] += 1
        if expect.opcode == D.CMD_RUN and expect.pending:
            handle = self.handles[expect.handle]
            handle.state = LOADED
            handle.run_expect = None
            status = expect.status if expect.status is not None or seen is None else seen.status
            if status == D.ST_OK:
                self.counters[D.CNT_RUNS_FINISHED] += 1
            elif status == D.ST_ABORTED:
                self.counters[D.CNT_ABORTS] += 1
        return expect

    # Knowledge the caller has about timing

    def run_unfinished(self, index):
        """The caller knows that the run or abort of handle `index` has not ended yet."""
        handle = self.handles[index]
        if handle.state == RUNNING:
            handle.state = STALLED
        elif handle.state == ABORTING:
            handle.state = DRAINING

    def run_number(self, index):
        """Run number of the current or last run of handle `index`."""
        return self.handles[index].run

    def run_posted(self, index, cookie):
        """A RUN of a loaded handle, posted outside the model because its operations are not modelled; return its Expect.

        The run ends OK unless charge_error() aborts it, and the caller
        reports its completion through retire().
        """
        handle = self.handles[index]
        self.counters[D.CNT_COMMANDS] += 1
        handle.next_run()
        expect = Expect(D.CMD_RUN, D.ST_OK, cookie, handle=index, pending=True)
        handle.state = STALLED
        handle.run_expect = expect
        self.pending[cookie] = expect
        return expect

    def charge_error(self, index, code, run=None):
        """An error of run `run` (the current one if None) of handle `index`; return whether it aborts the run.

        The first error of a run decides ERROR. An error of an earlier run,
        or one that arrives while the handle is not running, is dropped.
        """
        handle = self.handles[index]
        if run is not None and run % RUN_NUMBERS != handle.run:
            return False
        if handle.state not in (RUNNING, STALLED):
            return False
        handle.state = DRAINING if handle.state == STALLED else ABORTING
        handle.run_expect.status = D.ST_ABORTED
        handle.run_expect.error = code
        return True

    def work_request_timed_out(self, index, run=None):
        """A work request of run `run` of handle `index` timed out; return whether the run aborts.

        Counter 6 counts every timeout, also one whose error is dropped
        because its run has ended.
        """
        self.counters[D.CNT_WR_TIMEOUTS] += 1
        return self.charge_error(index, D.ERR_WR_TIMEOUT, run)

    def abort_race(self, command):
        """ABORT that meets the end of its run: the ABORT is OK, and the RUN is OK or ABORTED with HOST_ABORT."""
        handle = self._handle(command)
        if handle is None or handle.state != RUNNING:
            return self.command(command)
        self.counters[D.CNT_COMMANDS] += 1
        expect = Expect(D.CMD_ABORT, D.ST_OK, command.cookie, handle=command.handle & 0xFF)
        handle.run_expect.status = None
        handle.run_expect.error = None
        self.pending[command.cookie] = expect
        return expect

    def run_outcome_allowed(self, cqe):
        """Whether a RUN completion left open by abort_race is one of its two outcomes."""
        return (cqe.status, cqe.error) in ((D.ST_OK, 0), (D.ST_ABORTED, D.ERR_HOST_ABORT))

    def handle_state(self, index):
        return self.handles[index].state
