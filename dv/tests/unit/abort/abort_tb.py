"""Unit testbench of the error and abort unit."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from mdo_defs import D

SCHEDS = D.SCHED_COUNT
ENGINES = ("snd", "rcv", "xp", "mov")
UNITS = ("rsv", "dsp", "snd", "rcv", "xp", "mov")
RUN_TIMEOUT = D.ERR_RUN_TIMEOUT
HOST_ABORT = D.ERR_HOST_ABORT
# The unit needs three idle cycles of the busy bits, taken while aborting, and
# posts the completion two cycles after the last of them.
SETTLE_CYCLES = 3
DONE_LATENCY = 3
DRAIN_BOUND = SCHEDS + SETTLE_CYCLES + DONE_LATENCY
RUN_BITS = 8


class AbortModel:
    """Running and aborting state of every schedule, from the specification."""

    def __init__(self):
        self.running = [False] * SCHEDS
        self.aborting = [False] * SCHEDS
        self.error = [None] * SCHEDS
        self.started = 0
        self.done = 0

    def apply(self, run_start, run_done, requests):
        """One cycle of inputs. requests: list of (sched, error) in priority order."""
        first = {}
        for sched, error in requests:
            first.setdefault(sched, error)
        for sched, error in first.items():
            if self.running[sched] and not self.aborting[sched] and run_done != sched:
                self.aborting[sched] = True
                self.error[sched] = error
                self.started += 1
        if run_done is not None and not self.aborting[run_done]:
            self.running[run_done] = False
        if run_start is not None:
            self.running[run_start] = True

    def finish(self, sched):
        self.aborting[sched] = False
        self.running[sched] = False
        self.done += 1


class Env:
    """Drives the unit once per cycle and checks it against the model."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = AbortModel()
        self.cycle = 0
        self.timeout = 0
        self.run_start = None
        self.run_done = None
        self.host = None
        self.engine = {name: None for name in ENGINES}
        self.busy = {name: 0 for name in UNITS}
        self.busy_history = []
        self.quiet = [0] * SCHEDS
        self.dones = []
        self.rises = {}
        self.errors = []
        self.check_timeout = False
        self.rises_seen = {}
        self.started_at = {}
        # Units that pick work in the first aborting cycle, before their
        # registered copy of the flag is set: schedule -> (unit, cycles busy).
        self.late_pick = {}
        self.late_busy = []
        self.late_seen = []
        self.runs = [0] * SCHEDS
        self.stale_dropped = 0

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        self._drive_idle()
        Clock(dut.clk, 10, unit="ns").start()
        for _ in range(4):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self._run())
        await FallingEdge(dut.clk)

    def _drive_idle(self):
        dut = self.dut
        dut.csr_run_timeout.value = 0
        dut.hq_run_valid.value = 0
        dut.rsv_run_ready.value = 1
        dut.hq_run_handle.value = 0
        dut.rsv_run_done_valid.value = 0
        dut.rsv_run_done_handle.value = 0
        dut.hq_abort_valid.value = 0
        dut.hq_abort_handle.value = 0
        dut.hq_run_number.value = 0
        dut.xp_abort_run.value = 0
        for name in ENGINES:
            getattr(dut, f"{name}_abort_valid").value = 0
            getattr(dut, f"{name}_abort_sched").value = 0
            getattr(dut, f"{name}_abort_error").value = 0
        for name in UNITS:
            getattr(dut, f"{name}_busy").value = 0

    async def _run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            run_start, self.run_start = self.run_start, None
            run_done, self.run_done = self.run_done, None
            host, self.host = self.host, None
            engine = dict(self.engine)
            self.engine = {name: None for name in ENGINES}

            dut.csr_run_timeout.value = self.timeout
            if run_start is not None:
                self.started_at[run_start] = self.cycle
            dut.hq_run_valid.value = int(run_start is not None)
            dut.hq_run_handle.value = run_start or 0
            dut.rsv_run_done_valid.value = int(run_done is not None)
            dut.rsv_run_done_handle.value = run_done or 0
            dut.hq_abort_valid.value = int(host is not None)
            dut.hq_abort_handle.value = host or 0
            dut.hq_run_number.value = sum(run << (RUN_BITS * sched) for sched, run in enumerate(self.runs))
            for name in ENGINES:
                request = engine[name]
                getattr(dut, f"{name}_abort_valid").value = int(request is not None)
                if request is not None:
                    getattr(dut, f"{name}_abort_sched").value = request[0]
                    getattr(dut, f"{name}_abort_error").value = request[1]
            for entry in list(self.late_busy):
                name, sched, until = entry
                if self.cycle >= until:
                    self.set_busy(sched, [name], 0)
                    self.late_busy.remove(entry)

            # A transport error names the run of its request, the current one unless
            # the test gives another. One of an earlier run is dropped.
            request = engine["xp"]
            if request is not None:
                run = request[2] if len(request) > 2 else self.runs[request[0]]
                dut.xp_abort_run.value = run
                if run != self.runs[request[0]]:
                    engine["xp"] = None
                    self.stale_dropped += 1
            busy_all = 0
            for name in UNITS:
                getattr(dut, f"{name}_busy").value = self.busy[name]
                busy_all |= self.busy[name]
            self.busy_history.append(busy_all)

            await ReadOnly()
            aborting = dut.abt_aborting.value.to_unsigned()
            if int(dut.abt_cnt_abort.value) != int(dut.abt_done_valid.value):
                self.errors.append(f"cycle {self.cycle}: abt_cnt_abort differs from abt_done_valid")
            if int(dut.abt_done_valid.value):
                self._done(int(dut.abt_done_sched.value), int(dut.abt_done_error.value))
            for sched in range(SCHEDS):
                bit = bool((aborting >> sched) & 1)
                if bit and not self.model.aborting[sched]:
                    if self.check_timeout and self.model.running[sched]:
                        # timeouts are not modelled cycle by cycle; take them as seen
                        self.model.aborting[sched] = True
                        self.model.error[sched] = RUN_TIMEOUT
                        self.model.started += 1
                        self.rises_seen[sched] = self.cycle
                    else:
                        self.errors.append(f"cycle {self.cycle}: schedule {sched} aborting, model not")
                if not bit and self.model.aborting[sched]:
                    self.errors.append(f"cycle {self.cycle}: schedule {sched} not aborting, model is")
                if bit and sched not in self.rises:
                    self.rises[sched] = self.cycle
                    if sched in self.late_pick:
                        # its busy shows one register after the pick
                        name, length = self.late_pick.pop(sched)
                        self.set_busy(sched, [name], 1)
                        self.late_busy.append((name, sched, self.cycle + 1 + length))
                        self.late_seen.append((sched, self.cycle + 1 + length))
                if not bit:
                    self.rises.pop(sched, None)

            # drained schedules must finish within the bound
            for sched in range(SCHEDS):
                if self.model.aborting[sched] and not (busy_all >> sched) & 1:
                    self.quiet[sched] += 1
                    if self.quiet[sched] > DRAIN_BOUND:
                        self.errors.append(f"cycle {self.cycle}: schedule {sched} drained but not done")
                        self.quiet[sched] = -1000
                else:
                    self.quiet[sched] = 0

            requests = [engine[name][:2] for name in ENGINES if engine[name] is not None]
            if host is not None:
                requests.append((host, HOST_ABORT))
            self.model.apply(run_start, run_done, requests)
            if run_start is not None:
                self.runs[run_start] = (self.runs[run_start] + 1) % (1 << RUN_BITS)

    def _done(self, sched, error):
        history = self.busy_history
        if not self.model.aborting[sched]:
            self.errors.append(f"cycle {self.cycle}: done for {sched}, which is not aborting")
        elif error != self.model.error[sched]:
            self.errors.append(f"cycle {self.cycle}: done for {sched} error {error:#x}, model {self.model.error[sched]:#x}")
        window = history[-1 - DONE_LATENCY - SETTLE_CYCLES + 1:len(history) - DONE_LATENCY]
        if len(window) < SETTLE_CYCLES or any((busy >> sched) & 1 for busy in window):
            self.errors.append(f"cycle {self.cycle}: done for {sched} without {SETTLE_CYCLES} quiet cycles")
        self.model.finish(sched)
        self.dones.append((self.cycle, sched, error))

    def set_busy(self, sched, units, value):
        for name in units:
            if value:
                self.busy[name] |= 1 << sched
            else:
                self.busy[name] &= ~(1 << sched)

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk)

    async def start_run(self, sched):
        self.run_start = sched
        await self.cycles(1)

    async def wait_rises(self, scheds, limit):
        for _ in range(limit):
            if all(s in self.rises_seen for s in scheds):
                return
            await FallingEdge(self.dut.clk)
        assert False, f"no timeout for {[s for s in scheds if s not in self.rises_seen]}"

    def finish_check(self):
        assert not self.errors, "\n".join(self.errors[:10])


@cocotb.test()
async def engine_and_host_aborts(dut):
    """Each source aborts its schedule, which finishes once every unit is quiet."""
    env = Env(dut, 21)
    await env.start()
    sources = list(ENGINES) + ["host"]
    for index, source in enumerate(sources):
        sched = 3 + 7 * index
        await env.start_run(sched)
        units = env.rng.sample(UNITS, env.rng.randrange(1, 4))
        env.set_busy(sched, units, 1)
        await env.cycles(5)
        code = 0x20 + index
        if source == "host":
            env.host = sched
        else:
            env.engine[source] = (sched, code)
        await env.cycles(3)
        assert env.model.aborting[sched], f"{source} request did not abort {sched}"
        for unit in units:
            await env.cycles(env.rng.randrange(1, 20))
            env.set_busy(sched, [unit], 0)
            # a one-cycle blip of busy restarts the quiet count
            if unit == units[-1]:
                await env.cycles(1)
                env.set_busy(sched, ["dsp"], 1)
                await env.cycles(1)
                env.set_busy(sched, ["dsp"], 0)
        await env.cycles(10)
        dut._log.info("%s abort of %d finished: %s", source, sched, env.dones[-1] if env.dones else None)
        assert env.dones and env.dones[-1][1] == sched, f"{source} abort of {sched} did not finish"
    want = [0x20, 0x21, 0x22, 0x23, HOST_ABORT]
    assert [d[2] for d in env.dones] == want, f"errors {[hex(d[2]) for d in env.dones]}"
    env.finish_check()


@cocotb.test()
async def first_error_wins(dut):
    """Same-cycle requests take the first source in order, later requests are ignored."""
    env = Env(dut, 22)
    await env.start()
    for sched in (1, 2, 3):
        await env.start_run(sched)
        env.set_busy(sched, ["snd"], 1)
    env.engine = {"snd": None, "rcv": (1, 0x41), "xp": (1, 0x42), "mov": (2, 0x43)}
    env.host = 1
    await env.cycles(1)
    env.engine = {"snd": (2, 0x44), "rcv": None, "xp": None, "mov": (3, 0x45)}
    env.host = 3
    await env.cycles(1)
    env.engine = {"snd": (1, 0x46), "rcv": (3, 0x47), "xp": None, "mov": None}
    await env.cycles(3)
    for sched in (1, 2, 3):
        env.set_busy(sched, ["snd"], 0)
    await env.cycles(10)
    got = {d[1]: d[2] for d in env.dones}
    assert got == {1: 0x41, 2: 0x43, 3: 0x45}, f"errors {got}"
    env.finish_check()


@cocotb.test()
async def every_schedule_at_once(dut):
    """Sixty-four aborts drained in one cycle each finish exactly once."""
    env = Env(dut, 23)
    await env.start()
    for sched in range(SCHEDS):
        await env.start_run(sched)
        env.set_busy(sched, [env.rng.choice(UNITS)], 1)
    order = list(range(SCHEDS))
    env.rng.shuffle(order)
    while order:
        for name in ENGINES:
            if order:
                env.engine[name] = (order.pop(), env.rng.randrange(1, 256))
        if order:
            env.host = order.pop()
        await env.cycles(1)
    await env.cycles(5)
    assert all(env.model.aborting), "not every schedule is aborting"
    for name in UNITS:
        env.busy[name] = 0
    await env.cycles(SCHEDS + 10)
    scheds = [d[1] for d in env.dones]
    assert sorted(scheds) == list(range(SCHEDS)), "an abort was lost or finished twice"
    cycles = [d[0] for d in env.dones]
    assert cycles == list(range(cycles[0], cycles[0] + SCHEDS)), "done pulses were not back to back"
    dut._log.info("64 aborts finished in cycles %d..%d", cycles[0], cycles[-1])
    env.finish_check()


@cocotb.test()
async def idle_schedules_ignore_requests(dut):
    """Requests for a schedule that is not running are dropped."""
    env = Env(dut, 24)
    await env.start()
    env.engine["xp"] = (9, 0x22)
    env.host = 10
    await env.cycles(5)
    await env.start_run(11)
    await env.cycles(3)
    env.run_done = 11
    await env.cycles(1)
    env.engine["rcv"] = (11, 0x27)
    await env.cycles(5)
    assert not any(env.model.aborting)
    assert not env.dones
    # a request in the cycle of the run done is dropped as well
    await env.start_run(12)
    await env.cycles(2)
    env.run_done = 12
    env.engine["snd"] = (12, 0x22)
    await env.cycles(5)
    assert not env.dones
    env.finish_check()


def tick_of(timeout):
    shift = max(0, timeout.bit_length() - 8)
    return 1 << shift


@cocotb.test()
async def run_timeout(dut):
    """A run times out between its timeout and the stated resolution after it starts."""
    env = Env(dut, 25)
    await env.start()
    env.check_timeout = True
    for timeout in (1, 5, 100, 255, 256, 1000, 4097, 70000):
        env.timeout = timeout
        await env.cycles(3)
        scheds = (4, 40, 63)
        env.rises_seen = {}
        for sched in scheds:
            env.set_busy(sched, ["xp"], 1)
            await env.start_run(sched)
            await env.cycles(env.rng.randrange(0, 7))
        # this one finishes in time
        if timeout > 20:
            await env.start_run(20)
            await env.cycles(timeout // 2)
            env.run_done = 20
        bound = timeout + 2 * tick_of(timeout) + 4
        await env.wait_rises(set(scheds), bound + 20)
        for sched in scheds:
            elapsed = env.rises_seen[sched] - env.started_at[sched]
            dut._log.info("timeout %d: schedule %d aborted after %d cycles", timeout, sched, elapsed)
            assert timeout <= elapsed <= bound, f"timeout {timeout}: aborted after {elapsed}, allowed {timeout}..{bound}"
        await env.cycles(10)
        assert not env.model.aborting[20] and 20 not in env.rises_seen, "a finished run timed out"
        assert all(env.model.error[s] == RUN_TIMEOUT for s in scheds)
        for sched in scheds:
            env.set_busy(sched, ["xp"], 0)
        await env.cycles(10)
        assert not any(env.model.aborting), "timed-out runs did not finish their abort"
    # zero disables
    env.timeout = 0
    await env.cycles(3)
    await env.start_run(30)
    await env.cycles(3000)
    assert 30 not in env.rises_seen
    env.finish_check()


@cocotb.test()
async def random_requests(dut):
    """Random runs, requests and busy patterns against the model."""
    env = Env(dut, 26)
    await env.start()
    rng = env.rng
    for step in range(6000):
        if rng.random() < 0.05:
            idle = [s for s in range(SCHEDS) if not env.model.running[s] and not env.model.aborting[s]]
            if idle:
                env.run_start = rng.choice(idle)
        if rng.random() < 0.02:
            live = [s for s in range(SCHEDS) if env.model.running[s] and not env.model.aborting[s]]
            if live:
                env.run_done = rng.choice(live)
        for name in ENGINES:
            if rng.random() < 0.03:
                env.engine[name] = (rng.randrange(SCHEDS), rng.randrange(1, 256))
                if name == "xp" and rng.random() < 0.3:
                    sched = env.engine[name][0]
                    env.engine[name] += ((env.runs[sched] - rng.randrange(1, 3)) % (1 << RUN_BITS),)
        if rng.random() < 0.01:
            env.host = rng.randrange(SCHEDS)
        for name in UNITS:
            for _ in range(2):
                env.busy[name] ^= (rng.random() < 0.3) << rng.randrange(SCHEDS)
        if step % 1000 == 999:
            dut._log.info("step %d: %d aborts started, %d finished", step + 1, env.model.started, env.model.done)
        await env.cycles(1)
    for name in UNITS:
        env.busy[name] = 0
    await env.cycles(SCHEDS + 10)
    assert not any(env.model.aborting), "aborts left unfinished"
    assert env.model.started == env.model.done == len(env.dones)
    assert env.model.done > 20, "too few aborts to mean anything"
    assert env.stale_dropped > 10, "too few errors of earlier runs"
    env.finish_check()


@cocotb.test()
async def earlier_run_errors(dut):
    """A transport error of an earlier run of a schedule is dropped, one of its current run aborts it."""
    env = Env(dut, 27)
    env.runs[5] = 254
    await env.start()
    await env.start_run(5)
    await env.cycles(1)
    assert env.runs[5] == 255
    dut._log.info("error of run 254 during run 255")
    env.engine["xp"] = (5, 0x23, 254)
    await env.cycles(5)
    assert not env.model.aborting[5] and not env.dones
    assert env.dut.abt_aborting.value.to_unsigned() == 0
    dut._log.info("error of run 255 aborts it")
    env.engine["xp"] = (5, 0x22, 255)
    await env.cycles(1)
    env.engine["xp"] = (5, 0x23, 255)
    await env.cycles(SCHEDS)
    assert [(s, e) for _, s, e in env.dones] == [(5, 0x22)]

    dut._log.info("run number wraps to 0, an error of run 255 is now stale")
    await env.start_run(5)
    await env.cycles(1)
    assert env.runs[5] == 0
    env.engine["xp"] = (5, 0x22, 255)
    await env.cycles(5)
    assert not env.model.aborting[5]
    env.engine["mov"] = (5, 0x21)
    await env.cycles(SCHEDS + 5)
    assert [(s, e) for _, s, e in env.dones] == [(5, 0x22), (5, 0x21)]
    env.finish_check()


@cocotb.test()
async def abort_around_last_release(dut):
    """An abort in each cycle around the run done of its schedule, a unit that picks in the first aborting cycle, and a rerun at once."""
    env = Env(dut, 27)
    await env.start()
    sched = 17
    outcomes = []
    for offset in range(-4, 5):
        await env.start_run(sched)
        env.set_busy(sched, ["mov"], 1)
        env.late_pick[sched] = ("dsp", 1 + (offset % 3))
        await env.cycles(6)
        dones_before = len(env.dones)
        late_before = len(env.late_seen)
        # the last vertex completes: its engine goes idle and the run ends
        for step in range(-4, 5):
            if step == 0:
                env.set_busy(sched, ["mov"], 0)
                env.run_done = sched
            if step == offset:
                env.engine["xp"] = (sched, 0x30 + offset + 4)
            await env.cycles(1)
        aborted = env.model.aborting[sched] or len(env.dones) > dones_before
        if aborted:
            for _ in range(DRAIN_BOUND + 10):
                if len(env.dones) > dones_before:
                    break
                await env.cycles(1)
            assert len(env.dones) > dones_before, f"offset {offset}: abort did not finish"
            done_cycle = env.dones[-1][0]
            assert len(env.late_seen) == late_before + 1, f"offset {offset}: no pick in the first aborting cycle"
            late_end = env.late_seen[-1][1]
            dut._log.info("offset %+d: late pick busy until cycle %d, done in cycle %d", offset, late_end - 1, done_cycle)
            assert done_cycle >= late_end + SETTLE_CYCLES + DONE_LATENCY - 1, (
                f"offset {offset}: done in cycle {done_cycle} with a late pick busy until cycle {late_end - 1}")
        env.late_pick.pop(sched, None)
        # rerun at once, and let it end normally
        await env.start_run(sched)
        await env.cycles(3)
        assert env.model.running[sched] and not env.model.aborting[sched], f"offset {offset}: rerun not running"
        env.run_done = sched
        await env.cycles(DRAIN_BOUND)
        assert not env.model.running[sched] and not env.model.aborting[sched], f"offset {offset}: rerun did not end"
        outcomes.append((offset, "aborted" if aborted else "finished"))
        dut._log.info("abort %+d cycles from the run done: %s", offset, outcomes[-1][1])
    want = [(offset, "aborted" if offset < 0 else "finished") for offset in range(-4, 5)]
    assert outcomes == want, f"outcomes {outcomes}"
    env.finish_check()
