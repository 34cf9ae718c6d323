"""Dependency resolver bench: loads graphs through the loader ports, runs them and
checks every release against a reference model of the dependency counters."""

import collections
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

VBLOCK = 16
EBLOCK = 64
BLOCKS = 1088
SCHED_COUNT = 64
EPOCH_LAST = 255
PORTS = ("dsp", "snd", "rcv", "xp", "mov")

# Releases of an aborting schedule may still leave the pipeline for this many
# cycles after abt_aborting rises; later ones are errors.
ABORT_SLACK = 16
# The specification sets no bound from the last completion to rsv_run_done,
# because the completion waits behind the walks of every schedule. This bound
# only finds hangs; the largest lag seen is printed.
DONE_HANG = 6000
# the release target: n successors within n + RELEASE_SLACK cycles
RELEASE_SLACK = 8
UPDATE_TARGET = 0.8

LOADER_SIGNALS = {
    "ldr_sched_wr_valid": 0,
    "ldr_sched_wr_handle": 0,
    "ldr_sched_wr_vertex_count": 0,
    "ldr_sched_wr_root_start": 0,
    "ldr_sched_wr_root_count": 0,
    "ldr_vtx_wr_valid": 0,
    "ldr_vtx_wr_vertex": 0,
    "ldr_vtx_wr_sched": 0,
    "ldr_vtx_wr_edge_start": 0,
    "ldr_vtx_wr_edge_count": 0,
    "ldr_edge_wr_valid": 0,
    "ldr_edge_wr_addr": 0,
    "ldr_edge_wr_vertex": 0,
    "ldr_link_wr_valid": 0,
    "ldr_link_wr_block": 0,
    "ldr_link_wr_next": 0,
    "ldr_indeg_valid": 0,
    "ldr_indeg_vertex": 0,
    "ldr_cnt_wr_valid": 0,
    "ldr_cnt_wr_vertex": 0,
}


class Graph:
    """Logical graph: successor lists and the root span, duplicates allowed."""

    def __init__(self, succ, root=None, name="graph"):
        self.name = name
        self.n = len(succ)
        self.succ = [list(targets) for targets in succ]
        self.preds = [[] for _ in range(self.n)]
        has_pred = [False] * self.n
        for vertex, targets in enumerate(self.succ):
            for target in targets:
                self.preds[target].append(vertex)
                has_pred[target] = True
        if root is None:
            root = [v for v in range(self.n) if not has_pred[v]]
        self.root = list(root)
        self.edges = self.root + [t for targets in self.succ for t in targets]
        self.starts = []
        position = len(self.root)
        for targets in self.succ:
            self.starts.append(position)
            position += len(targets)
        self.indeg = collections.Counter(self.edges)
        unreached = [v for v in range(self.n) if self.indeg[v] == 0]
        assert not unreached, f"{name}: vertices {unreached[:8]} have no predecessor"


def random_dag(rng, n, name="dag"):
    """Random DAG with sinks, duplicate edges and an occasional wide vertex."""
    succ = []
    for vertex in range(n):
        later = n - vertex - 1
        count = 0 if later == 0 else rng.choice([0, 0, 1, 1, 2, 3, 4, 7])
        if later and rng.random() < 0.03:
            count = rng.randrange(16, 80)
        targets = [rng.randrange(vertex + 1, n) for _ in range(count)]
        if targets and rng.random() < 0.25:
            targets.insert(rng.randrange(len(targets) + 1), rng.choice(targets))
        succ.append(targets)
    return Graph(succ, name=name)


def binary_tree(n):
    return Graph([[c for c in (2 * v + 1, 2 * v + 2) if c < n] for v in range(n)], name="binary tree")


def random_tree(rng, n, window=64):
    """Each vertex but the first has one predecessor among the `window` before it."""
    succ = [[] for _ in range(n)]
    for vertex in range(1, n):
        succ[rng.randrange(max(0, vertex - window), vertex)].append(vertex)
    return Graph(succ, name="random tree")


def fan_graph(targets, name):
    """Vertex 0 fans out to `targets`; every vertex it does not reach hangs off the root."""
    n = max(targets, default=0) + 1
    reached = set(targets)
    succ = [list(targets)] + [[] for _ in range(n - 1)]
    root = [0] + [v for v in range(1, n) if v not in reached]
    return Graph(succ, root=root, name=name)


class Loaded:
    """A graph placed in physical vertex and edge blocks under one handle."""

    def __init__(self, handle, graph, vblocks, eblocks):
        self.handle = handle
        self.graph = graph
        self.vblocks = vblocks
        self.eblocks = eblocks
        self.vphys = [vblocks[v // VBLOCK] * VBLOCK + v % VBLOCK for v in range(graph.n)]
        self.epoch = 0
        self.rewrite_due = False
        self.runs_offered = 0

    def ephys(self, index):
        return self.eblocks[index // EBLOCK] * EBLOCK + index % EBLOCK

    def transactions(self, rng, pair=0.6):
        """Loader writes in the order a loader produces them."""
        graph = self.graph
        txns = [{"sched": (self.handle, graph.n, self.ephys(0), len(graph.root))}]
        for vertex in range(graph.n):
            count = len(graph.succ[vertex])
            start = self.ephys(min(graph.starts[vertex], len(graph.edges) - 1))
            txns.append({"vtx": (self.vphys[vertex], self.handle, start, count)})
        for index in range(len(self.eblocks) - 1):
            txns.append({"link": (self.eblocks[index], self.eblocks[index + 1])})
        for index, target in enumerate(graph.edges):
            edge = (self.ephys(index), self.vphys[target])
            if rng.random() < pair:
                txns.append({"edge": edge, "indeg": self.vphys[target]})
            else:
                txns.append({"edge": edge})
                txns.append({"indeg": self.vphys[target]})
        return txns


class Run:
    def __init__(self, loaded, number, cycle, rewrite):
        self.loaded = loaded
        self.number = number
        self.start = cycle
        self.rewrite = rewrite
        self.rewrite_done = not rewrite
        self.released = {}
        self.completed = {}
        self.done = None
        self.abort = None


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.errors = []
        self.written = {}
        self.free_v = list(range(BLOCKS))
        self.free_e = list(range(BLOCKS))
        self.rng.shuffle(self.free_v)
        self.rng.shuffle(self.free_e)
        self.loaded = {}
        self.owner = {}
        self.runs = {}
        self.all_runs = []
        # loader side
        self.ldr_q = collections.deque()
        self.ldr_cur = None
        self.ldr_gap = 0.1
        self.indeg_model = {}
        self.acks = collections.deque()
        self.first_acks = collections.Counter()
        self.rewrite_busy = None
        self.rewrite_count = collections.Counter()
        # run side
        self.run_q = collections.deque()
        self.run_cur = None
        # completion side
        self.port_q = {p: collections.deque() for p in PORTS}
        self.port_cur = {p: None for p in PORTS}
        self.taken = collections.deque()
        self.hold = set()
        self.policy = self.random_policy
        self.aborting = 0
        self.busy = 0
        self.busy_cycles = []
        self.release_log = []
        self.accept_log = []
        self.trace = bool(os.environ.get("MDO_TRACE"))
        self.done_lag = 0
        self.refused = 0

    # setup

    @classmethod
    async def create(cls, dut, seed):
        bench = cls(dut, seed)
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        for name, value in LOADER_SIGNALS.items():
            bench.put(name, value)
        for name in ("ldr_rewrite_ready", "ldr_rewrite_done", "hq_run_valid", "hq_run_handle", "abt_aborting"):
            bench.put(name, 0)
        for port in PORTS:
            for field in ("valid", "sched", "vertex"):
                bench.put(f"{port}_cpl_{field}", 0)
        dut.rst_n.value = 0
        for _ in range(5):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(bench.loop())
        return bench

    def put(self, name, value):
        if self.written.get(name) != value:
            getattr(self.dut, name).value = value
            self.written[name] = value

    def error(self, text):
        message = f"cycle {self.cycle}: {text}"
        self.dut._log.error(message)
        self.errors.append(message)

    def log(self, text):
        self.dut._log.info(text)

    # graphs

    async def load(self, handle, graph, pair=0.6):
        if handle in self.loaded:
            self.unload(handle)
        vcount = (graph.n + VBLOCK - 1) // VBLOCK
        ecount = max(1, (len(graph.edges) + EBLOCK - 1) // EBLOCK)
        assert vcount <= len(self.free_v) and ecount <= len(self.free_e), "bench ran out of blocks"
        loaded = Loaded(handle, graph, [self.free_v.pop() for _ in range(vcount)], [self.free_e.pop() for _ in range(ecount)])
        self.loaded[handle] = loaded
        for vertex, phys in enumerate(loaded.vphys):
            self.owner[phys] = (handle, vertex)
        self.first_acks[handle] = 0
        if self.trace:
            self.log(f"handle {handle}: vertex blocks {loaded.vblocks[:4]} edge blocks {loaded.eblocks[:4]}, "
                     f"root span at {loaded.ephys(0)}")
        self.ldr_q.extend(loaded.transactions(self.rng, pair))
        self.ldr_q.append({"loaded": handle})
        start = self.cycle
        while self.ldr_q or self.ldr_cur is not None or self.acks:
            await RisingEdge(self.dut.clk)
            if self.cycle - start > 40 * (graph.n + len(graph.edges)) + 2000:
                self.error(f"load of {graph.name} into handle {handle} stalled with {len(self.ldr_q)} writes left")
                break
        if self.first_acks[handle] != graph.n:
            self.error(f"load of handle {handle}: {self.first_acks[handle]} in-degree acks with first set, expected {graph.n}")
        return loaded

    def unload(self, handle):
        loaded = self.loaded.pop(handle)
        for phys in loaded.vphys:
            self.owner.pop(phys, None)
        self.free_v.extend(loaded.vblocks)
        self.free_e.extend(loaded.eblocks)

    # runs

    def offer_run(self, handle):
        loaded = self.loaded[handle]
        loaded.runs_offered += 1
        rewrite = loaded.epoch == EPOCH_LAST
        if rewrite:
            loaded.rewrite_due = True
        loaded.epoch = 1 if rewrite else loaded.epoch + 1
        self.run_q.append((handle, rewrite))

    async def run(self, handle, timeout=None):
        """Offer one run and wait until it is done."""
        self.offer_run(handle)
        number = self.loaded[handle].runs_offered
        return await self.wait_run(handle, number, timeout)

    async def wait_run(self, handle, number, timeout=None):
        graph = self.loaded[handle].graph
        limit = timeout or (60 * (graph.n + len(graph.edges)) + 3000)
        start = self.cycle
        while True:
            run = self.runs.get(handle)
            if run is not None and run.number == number and run.done is not None:
                return run
            if self.cycle - start > limit:
                run_text = "not started" if run is None or run.number != number else (
                    f"{len(run.released)} released, {len(run.completed)} completed of {graph.n}")
                self.error(f"run {number} of handle {handle} ({graph.name}) not done after {limit} cycles: {run_text}")
                return run
            await RisingEdge(self.dut.clk)

    async def idle(self, cycles):
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)

    async def quiesce(self, limit=20000):
        """Wait until nothing is queued on any side and rsv_busy is low."""
        start = self.cycle
        while True:
            pending = any(self.port_q[p] or self.port_cur[p] for p in PORTS)
            if not pending and not self.ldr_q and self.ldr_cur is None and not self.run_q and self.run_cur is None and self.busy == 0:
                break
            if self.cycle - start > limit:
                self.error(f"no quiet state after {limit} cycles, rsv_busy {self.busy:#x}")
                break
            await RisingEdge(self.dut.clk)
        await self.idle(4)
        if self.taken:
            self.error(f"{len(self.taken)} rsv_cpl_taken pulses missing")
            self.taken.clear()

    # completions

    def random_policy(self, handle, vertex):
        delay = self.rng.choice([0, 0, 0, 1, 2, 3, 5, 9]) if self.rng.random() < 0.95 else self.rng.randrange(20, 60)
        return self.rng.choice(PORTS), delay

    def nop_policy(self, handle, vertex):
        return "dsp", 0

    def complete(self, handle, vertex, port="dsp", delay=0):
        phys = self.loaded[handle].vphys[vertex]
        self.port_q[port].append((self.cycle + 1 + delay, handle, phys))

    def abort(self, handle, keep=0.3):
        """Raise abt_aborting; completions not yet offered are mostly dropped, as the engines drain."""
        self.aborting |= 1 << handle
        run = self.runs.get(handle)
        if run is not None and run.done is None:
            run.abort = self.cycle
        for port in PORTS:
            queue = self.port_q[port]
            self.port_q[port] = collections.deque(
                item for item in queue if item[1] != handle or self.rng.random() < keep)

    def abort_clear(self, handle):
        self.aborting &= ~(1 << handle)

    # cycle loop

    async def loop(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            self.drive()
            await ReadOnly()
            self.sample()

    def drive(self):
        rng = self.rng

        # loader writes, the done pulse of a rewrite, markers
        self.put("ldr_rewrite_done", 0)
        while self.ldr_cur is None and self.ldr_q and rng.random() >= self.ldr_gap:
            txn = self.ldr_q.popleft()
            if "loaded" in txn:
                continue
            if "rewrite_done" in txn:
                self.put("ldr_rewrite_done", 1)
                run = self.runs.get(txn["rewrite_done"])
                if run is not None and run.rewrite:
                    run.rewrite_done = True
                self.rewrite_busy = None
                break
            self.ldr_cur = txn
        txn = self.ldr_cur or {}
        values = dict(LOADER_SIGNALS)
        if "sched" in txn:
            handle, count, start, root = txn["sched"]
            values.update(ldr_sched_wr_valid=1, ldr_sched_wr_handle=handle, ldr_sched_wr_vertex_count=count,
                          ldr_sched_wr_root_start=start, ldr_sched_wr_root_count=root)
        if "vtx" in txn:
            vertex, handle, start, count = txn["vtx"]
            values.update(ldr_vtx_wr_valid=1, ldr_vtx_wr_vertex=vertex, ldr_vtx_wr_sched=handle,
                          ldr_vtx_wr_edge_start=start, ldr_vtx_wr_edge_count=count)
        if "link" in txn:
            values.update(ldr_link_wr_valid=1, ldr_link_wr_block=txn["link"][0], ldr_link_wr_next=txn["link"][1])
        if "edge" in txn:
            values.update(ldr_edge_wr_valid=1, ldr_edge_wr_addr=txn["edge"][0], ldr_edge_wr_vertex=txn["edge"][1])
        if "indeg" in txn:
            values.update(ldr_indeg_valid=1, ldr_indeg_vertex=txn["indeg"])
        if "cnt" in txn:
            values.update(ldr_cnt_wr_valid=1, ldr_cnt_wr_vertex=txn["cnt"])
        for name, value in values.items():
            self.put(name, value)

        # the loader accepts a rewrite whenever it is idle
        self.put("ldr_rewrite_ready", int(self.rewrite_busy is None and self.ldr_cur is None and not self.ldr_q))

        # run starts
        if self.run_cur is None and self.run_q:
            self.run_cur = self.run_q.popleft()
        self.put("hq_run_valid", int(self.run_cur is not None))
        if self.run_cur is not None:
            self.put("hq_run_handle", self.run_cur[0])

        # completion ports, random gaps in front of each offer
        for port in PORTS:
            queue = self.port_q[port]
            if self.port_cur[port] is None and queue and queue[0][0] <= self.cycle:
                self.port_cur[port] = queue.popleft()
            cur = self.port_cur[port]
            self.put(f"{port}_cpl_valid", int(cur is not None))
            if cur is not None:
                self.put(f"{port}_cpl_sched", cur[1])
                self.put(f"{port}_cpl_vertex", cur[2])

        self.put("abt_aborting", self.aborting)

    def sample(self):
        dut = self.dut
        cycle = self.cycle

        # loader transfers and in-degree acks
        if self.ldr_cur is not None and int(dut.rsv_ldr_ready.value):
            txn = self.ldr_cur
            self.ldr_cur = None
            if "vtx" in txn:
                self.indeg_model[txn["vtx"][0]] = 0
            if "indeg" in txn:
                vertex = txn["indeg"]
                self.indeg_model[vertex] = self.indeg_model.get(vertex, 0) + 1
                self.acks.append((vertex, self.indeg_model[vertex] == 1))
        if int(dut.rsv_indeg_ack_valid.value):
            first = int(dut.rsv_indeg_ack_first.value)
            if not self.acks:
                self.error("in-degree ack with no increment outstanding")
            else:
                vertex, expected = self.acks.popleft()
                if first != int(expected):
                    self.error(f"in-degree ack of vertex {vertex}: first {first}, expected {int(expected)}")
                if first and vertex in self.owner:
                    self.first_acks[self.owner[vertex][0]] += 1

        # epoch rewrite request
        if int(dut.rsv_rewrite_valid.value) and int(dut.ldr_rewrite_ready.value):
            handle = int(dut.rsv_rewrite_sched.value)
            loaded = self.loaded.get(handle)
            self.rewrite_count[handle] += 1
            if loaded is None or not loaded.rewrite_due:
                self.error(f"rewrite asked for handle {handle}, whose next run is not at epoch {EPOCH_LAST}")
            else:
                loaded.rewrite_due = False
                self.rewrite_busy = handle
                for phys in loaded.vphys:
                    self.ldr_q.append({"cnt": phys})
                self.ldr_q.append({"rewrite_done": handle})

        # run starts
        if self.run_cur is not None and int(dut.rsv_run_ready.value):
            handle, rewrite = self.run_cur
            self.run_cur = None
            previous = self.runs.get(handle)
            if previous is not None and previous.done is None and previous.abort is None:
                self.error(f"run of handle {handle} accepted while its previous run is still going")
            loaded = self.loaded[handle]
            run = Run(loaded, loaded.runs_offered, cycle, rewrite)
            if rewrite and not loaded.rewrite_due and self.rewrite_busy != handle:
                run.rewrite_done = True
            self.runs[handle] = run
            self.all_runs.append(run)
            if self.trace:
                self.log(f"cycle {cycle}: run {run.number} of handle {handle} accepted")

        # completions accepted
        offered = any(self.port_cur[port] is not None for port in PORTS)
        taken = False
        for port in PORTS:
            cur = self.port_cur[port]
            if cur is None or not int(getattr(dut, f"rsv_{port}_cpl_ready").value):
                continue
            taken = True
            self.port_cur[port] = None
            _, handle, phys = cur
            self.accept_log.append((cycle, handle, phys, port))
            if self.trace:
                self.log(f"cycle {cycle}: completion of {handle}/{self.owner.get(phys)} phys {phys} on {port}")
            run = self.runs.get(handle)
            owner = self.owner.get(phys)
            if run is not None and owner is not None:
                run.completed[owner[1]] = cycle
            if port != "dsp":
                self.taken.append(handle)
        if offered and not taken:
            self.refused += 1
        if int(dut.rsv_cpl_taken_valid.value):
            sched = int(dut.rsv_cpl_taken_sched.value)
            if not self.taken:
                self.error(f"rsv_cpl_taken for schedule {sched} with no transfer completion accepted")
            else:
                expected = self.taken.popleft()
                if expected != sched:
                    self.error(f"rsv_cpl_taken for schedule {sched}, expected {expected}")

        # releases
        if int(dut.rsv_release_valid.value):
            self.on_release(int(dut.rsv_release_sched.value), int(dut.rsv_release_vertex.value))

        # run done
        if int(dut.rsv_run_done_valid.value):
            self.on_done(int(dut.rsv_run_done_handle.value))

        self.busy = int(dut.rsv_busy.value)
        if self.busy:
            self.busy_cycles.append(cycle)
        self.check_overdue()

    def on_release(self, handle, phys):
        cycle = self.cycle
        self.release_log.append((cycle, handle, phys))
        if self.trace:
            self.log(f"cycle {cycle}: release {handle}/{self.owner.get(phys)} phys {phys}")
        owner = self.owner.get(phys)
        if owner is None or owner[0] != handle:
            self.error(f"release of physical vertex {phys} for schedule {handle}, which owns {owner}")
            return
        vertex = owner[1]
        run = self.runs.get(handle)
        if run is None or run.done is not None:
            self.error(f"release of schedule {handle} vertex {vertex} with no run going")
            return
        graph = run.loaded.graph
        if run.abort is not None and cycle > run.abort + ABORT_SLACK:
            self.error(f"release of schedule {handle} vertex {vertex} {cycle - run.abort} cycles into its abort")
        if not run.rewrite_done:
            self.error(f"release of schedule {handle} vertex {vertex} before its counter rewrite finished")
        if vertex in run.released:
            self.error(f"schedule {handle} vertex {vertex} released twice in run {run.number}")
            return
        if cycle <= run.start:
            self.error(f"schedule {handle} vertex {vertex} released before its run started")
        for pred in graph.preds[vertex]:
            accepted = run.completed.get(pred)
            if accepted is None or accepted >= cycle:
                self.error(f"schedule {handle} vertex {vertex} released before predecessor {pred} completed")
                break
        run.released[vertex] = cycle
        if run.abort is not None or (handle, vertex) in self.hold:
            return
        port, delay = self.policy(handle, vertex)
        self.complete(handle, vertex, port, delay)

    def on_done(self, handle):
        cycle = self.cycle
        run = self.runs.get(handle)
        if run is None or run.done is not None:
            self.error(f"rsv_run_done for handle {handle} with no run going")
            return
        if run.abort is not None:
            self.error(f"rsv_run_done for handle {handle}, whose run was aborted")
        graph = run.loaded.graph
        missing = [v for v in range(graph.n) if run.completed.get(v, cycle) >= cycle]
        if missing:
            self.error(f"rsv_run_done for handle {handle} with {len(missing)} vertices not completed, first {missing[0]}")
        unreleased = [v for v in range(graph.n) if v not in run.released]
        if unreleased:
            self.error(f"rsv_run_done for handle {handle} with {len(unreleased)} vertices never released")
        run.done = cycle
        if run.completed:
            self.done_lag = max(self.done_lag, cycle - max(run.completed.values()))

    def check_overdue(self):
        """A run whose every vertex completed must report done before DONE_HANG cycles."""
        for handle, run in self.runs.items():
            if run.done is not None or run.abort is not None or getattr(run, "overdue", False):
                continue
            graph = run.loaded.graph
            if len(run.completed) == graph.n and self.cycle - max(run.completed.values()) > DONE_HANG:
                run.overdue = True
                self.error(f"handle {handle}: every vertex completed but no rsv_run_done within {DONE_HANG} cycles")

    def finish(self, name):
        self.log(f"{name}: {len(self.all_runs)} runs, {len(self.release_log)} releases, "
                 f"{len(self.accept_log)} completions, largest lag from last completion to run done {self.done_lag} cycles")
        if self.errors:
            self.log(f"{name}: {len(self.errors)} errors, first: {self.errors[0]}")
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[:5]}"


# tests


def check_run(bench, run, handle):
    if run is None:
        return
    graph = run.loaded.graph
    if len(run.released) != graph.n:
        bench.error(f"handle {handle} run {run.number}: {len(run.released)} of {graph.n} vertices released")


@cocotb.test()
async def small_graphs(dut):
    """Directed graphs: single vertex, all roots, chain, diamond, duplicates, block crossings, rerun."""
    bench = await Bench.create(dut, 11)
    graphs = [
        Graph([[]], name="single vertex"),
        Graph([[] for _ in range(40)], name="forty roots"),
        Graph([[v + 1] for v in range(19)] + [[]], name="chain"),
        Graph([[1, 2], [3], [3], []], name="diamond"),
        Graph([[1, 1, 1], [2, 2], []], name="duplicate edges"),
        Graph([[1] * 70, list(range(2, 130)), []] + [[] for _ in range(127)], name="spans across edge blocks"),
        Graph([list(range(1, 17)), [17]] + [[17] for _ in range(15)] + [[]], name="join of sixteen"),
    ]
    for handle, graph in enumerate(graphs):
        bench.log(f"load {graph.name} into handle {handle}")
        await bench.load(handle, graph)
    for number in range(3):
        for handle, graph in enumerate(graphs):
            run = await bench.run(handle)
            check_run(bench, run, handle)
        bench.log(f"pass {number + 1}: {len(graphs)} graphs ran")
    await bench.quiesce()
    bench.finish("small_graphs")


@cocotb.test()
async def completion_beside_run_start(dut):
    """A completion with no successors accepted a few cycles before the RUN of another schedule."""
    bench = await Bench.create(dut, 41)
    bench.policy = bench.nop_policy
    await bench.load(1, Graph([[1], []], name="pair"))
    await bench.load(2, Graph([[]], name="single"))
    for gap in range(-2, 10):
        bench.hold = {(1, 1)}
        bench.offer_run(1)
        first = bench.loaded[1].runs_offered
        while bench.runs.get(1) is None or bench.runs[1].number != first or 1 not in bench.runs[1].released:
            await RisingEdge(dut.clk)
        await bench.idle(20)
        bench.hold = set()
        if gap < 0:
            bench.offer_run(2)
            await bench.idle(-gap)
            bench.complete(1, 1, "dsp", 0)
        else:
            bench.complete(1, 1, "dsp", 0)
            await bench.idle(gap)
            bench.offer_run(2)
        second = bench.loaded[2].runs_offered
        run_pair = await bench.wait_run(1, first, timeout=500)
        run_single = await bench.wait_run(2, second, timeout=500)
        check_run(bench, run_pair, 1)
        check_run(bench, run_single, 2)
        if run_pair is not None and run_single is not None and 1 in run_pair.completed:
            bench.log(f"offset {gap}: completion accepted at {run_pair.completed[1]}, run accepted at {run_single.start}")
        await bench.quiesce()
    bench.finish("completion_beside_run_start")


@cocotb.test()
async def random_graphs(dut):
    """Random DAGs on fixed seeds, several schedules at once, reruns and reloads."""
    bench = await Bench.create(dut, 3)
    for seed in (1, 2, 3):
        rng = random.Random(seed * 7919)
        handles = rng.sample(range(SCHED_COUNT), 5)
        for handle in handles:
            await bench.load(handle, random_dag(rng, rng.randrange(20, 300), name=f"dag seed {seed} h{handle}"))
        for rounds in range(3):
            numbers = []
            for handle in handles:
                bench.offer_run(handle)
                numbers.append((handle, bench.loaded[handle].runs_offered))
            for handle, number in numbers:
                check_run(bench, await bench.wait_run(handle, number), handle)
            bench.log(f"seed {seed} round {rounds + 1}: {len(handles)} schedules ran together")
            # reload one handle on reused blocks
            handle = handles[rounds % len(handles)]
            await bench.quiesce()
            await bench.load(handle, random_dag(rng, rng.randrange(20, 300), name=f"dag seed {seed} h{handle} reloaded"))
        await bench.quiesce()
        for handle in handles:
            bench.unload(handle)
    bench.finish("random_graphs")


async def measure_fan(bench, handle, targets, name, port="dsp"):
    """Release latency of vertex 0 with the given successor list.

    Every other vertex is held without a completion, so nothing but the walk of
    vertex 0 runs during the measurement. The run is finished later by
    finish_fans().
    """
    graph = fan_graph(targets, name)
    loaded = await bench.load(handle, graph)
    leaves = set(targets)
    bench.hold |= {(handle, v) for v in range(graph.n)}
    bench.offer_run(handle)
    number = loaded.runs_offered
    start = bench.cycle
    while True:
        run = bench.runs.get(handle)
        if run is not None and run.number == number and len(run.released) == len(graph.root):
            break
        if bench.cycle - start > 4 * graph.n + 2000:
            bench.error(f"{name}: root walk released {0 if run is None else len(run.released)} of {len(graph.root)}")
            return None, None
        await RisingEdge(bench.dut.clk)
    await bench.idle(20)
    bench.complete(handle, 0, port, 0)
    while 0 not in run.completed:
        await RisingEdge(bench.dut.clk)
    accepted = run.completed[0]
    limit = accepted + 4 * len(targets) + 200
    while bench.cycle < limit and len(run.released) < graph.n:
        await RisingEdge(bench.dut.clk)
    missing = leaves - set(run.released)
    if missing:
        bench.error(f"{name}: {len(missing)} successors not released by cycle {limit}")
        return None, run
    return max(run.released[v] for v in leaves) - accepted, run


async def finish_fans(bench, pending):
    """Complete every held vertex of the measured fans and let their runs finish."""
    bench.hold = set()
    for handle, run in pending:
        for vertex in range(run.loaded.graph.n):
            if vertex not in run.completed:
                bench.complete(handle, vertex, "dsp", 0)
    for handle, run in pending:
        check_run(bench, await bench.wait_run(handle, run.number), handle)
    await bench.quiesce()


@cocotb.test()
async def release_latency(dut):
    """n successors released within n + 8 cycles of the completion, for spread and same-bank patterns."""
    bench = await Bench.create(dut, 5)
    bench.policy = bench.nop_policy
    cases = [
        ("n=1", [1]),
        ("n=8", list(range(1, 9))),
        ("n=64", list(range(1, 65))),
        ("n=4096", list(range(1, 4097))),
        ("n=8 same bank", [8 * k for k in range(1, 9)]),
        ("n=64 same bank", [8 * k for k in range(1, 65)]),
        ("n=512 same bank", [8 * k for k in range(1, 513)]),
        ("n=4096 same bank, 512 vertices 8 times", [8 * k for k in range(1, 513)] * 8),
        ("n=64 stride 4", [4 * k for k in range(1, 65)]),
        ("n=64 stride 16", [16 * k for k in range(1, 65)]),
        ("n=64 each successor 4 times in a row", [v for v in range(1, 17) for _ in range(4)]),
        ("n=64 one successor 64 times", [1] * 64),
    ]
    results = []
    pending = []
    for index, (name, targets) in enumerate(cases):
        latency, run = await measure_fan(bench, index, targets, name)
        if run is not None:
            pending.append((index, run))
        n = len(targets)
        results.append((name, n, latency))
        verdict = "ok" if latency is not None and latency <= n + RELEASE_SLACK else "MISSED"
        bench.log(f"release latency {name}: {latency} cycles, target {n + RELEASE_SLACK} ({verdict})")
        if latency is not None and latency > n + RELEASE_SLACK:
            bench.error(f"{name}: last successor released {latency} cycles after the completion, target {n + RELEASE_SLACK}")
    bench.log("release latency, cycles from the completion accepted to the last successor released:")
    for name, n, latency in results:
        bench.log(f"  {name:42s} n={n:5d} latency={latency} target={n + RELEASE_SLACK}")
    bench.log("complete the held vertices and finish the runs")
    await finish_fans(bench, pending)
    bench.finish("release_latency")


@cocotb.test()
async def load_beside_runs(dut):
    """A load writes the vertex table while held completions arrive on every port."""
    bench = await Bench.create(dut, 37)
    rng = random.Random(37)
    bench.ldr_gap = 0.0
    handles = [20, 21, 22]
    width = 200
    for handle in handles:
        succ = [list(range(1, width + 1))] + [[width + 1] for _ in range(width)] + [[]]
        await bench.load(handle, Graph(succ, name=f"fan and join of {width}"))
    await bench.quiesce()
    for number in range(3):
        bench.hold = {(handle, v) for handle in handles for v in range(1, width + 1)}
        numbers = []
        for handle in handles:
            bench.offer_run(handle)
            numbers.append(bench.loaded[handle].runs_offered)
        bench.log(f"round {number + 1}: wait until the {width} successors of each fan are released")
        start = bench.cycle
        while not all(bench.runs.get(handle) is not None and bench.runs[handle].number == run_number
                      and len(bench.runs[handle].released) > width
                      for handle, run_number in zip(handles, numbers)):
            if bench.cycle - start > 5000:
                bench.error(f"round {number + 1}: fans not released after 5,000 cycles")
                break
            await RisingEdge(dut.clk)
        refused = bench.refused
        load = cocotb.start_soon(bench.load(30 + number, random_dag(rng, 900, name=f"loaded beside runs {number + 1}")))
        await bench.idle(8)
        bench.hold = set()
        for handle in handles:
            for vertex in range(1, width + 1):
                bench.complete(handle, vertex, rng.choice(PORTS), 0)
        await load
        for handle, run_number in zip(handles, numbers):
            check_run(bench, await bench.wait_run(handle, run_number), handle)
        bench.log(f"round {number + 1}: {len(handles) * width} completions beside a load of 900 vertices, "
                  f"{bench.refused - refused} cycles with every offered completion refused")
    await bench.quiesce()
    for number in range(3):
        check_run(bench, await bench.run(30 + number), 30 + number)
    await bench.quiesce()
    if bench.refused == 0:
        bench.error("no completion ever met a full arrival buffer, so the case was not reached")
    bench.finish("load_beside_runs")


@cocotb.test()
async def epoch_wrap(dut):
    """258 runs of one schedule cross the epoch wrap; a neighbour keeps running."""
    bench = await Bench.create(dut, 17)
    small = Graph([[1, 2, 2], [3], [3], [4], []], name="small")
    other = random_dag(random.Random(99), 60, name="neighbour")
    await bench.load(3, small)
    await bench.load(9, other)
    neighbour_runs = 0
    bench.offer_run(9)
    neighbour_number = bench.loaded[9].runs_offered
    for number in range(1, 259):
        run = await bench.run(3, timeout=3000)
        check_run(bench, run, 3)
        neighbour = bench.runs.get(9)
        if neighbour is not None and neighbour.number == neighbour_number and neighbour.done is not None:
            check_run(bench, neighbour, 9)
            neighbour_runs += 1
            bench.offer_run(9)
            neighbour_number = bench.loaded[9].runs_offered
        if number in (1, 254, 255, 256, 257, 258):
            bench.log(f"run {number} of the small schedule done, rewrites so far {bench.rewrite_count[3]}")
        if number == 255 and bench.rewrite_count[3] != 0:
            bench.error(f"counter rewrite asked before run 256 ({bench.rewrite_count[3]} so far)")
    await bench.wait_run(9, neighbour_number)
    await bench.quiesce()
    bench.log(f"neighbour schedule completed {neighbour_runs + 1} runs across the wrap")
    if bench.rewrite_count[3] != 1:
        bench.error(f"{bench.rewrite_count[3]} counter rewrites for 258 runs, expected 1")
    if bench.rewrite_count[9] != 0:
        bench.error(f"neighbour schedule asked for {bench.rewrite_count[9]} rewrites")
    bench.finish("epoch_wrap")


async def wait_drained(bench, handle, limit):
    """Cycles until rsv_busy of `handle` is low and the bench holds no completion of it.

    The abort unit ends an abort only when every unit is idle for the schedule,
    and the bench plays the engines, so its own queued completions count too.
    """
    start = bench.cycle

    def pending():
        return any(item[1] == handle for p in PORTS for item in bench.port_q[p]) or any(
            bench.port_cur[p] is not None and bench.port_cur[p][1] == handle for p in PORTS)

    while bench.busy & (1 << handle) or pending():
        if bench.cycle - start > limit:
            return None
        await RisingEdge(bench.dut.clk)
    return bench.cycle - start


@cocotb.test()
async def abort_during_wide_walk(dut):
    """Abort a schedule while it walks 4,096 successors; a neighbour runs on; then rerun."""
    bench = await Bench.create(dut, 23)
    wide = fan_graph(list(range(1, 4097)), "wide")
    neighbour = random_dag(random.Random(5), 200, name="neighbour")
    await bench.load(4, wide)
    await bench.load(40, neighbour)
    bench.hold = {(4, 0)}
    bench.offer_run(4)
    bench.offer_run(40)
    while bench.runs.get(4) is None or 0 not in bench.runs[4].released:
        await RisingEdge(dut.clk)
    bench.hold = set()
    bench.complete(4, 0, "mov", 0)
    await bench.idle(200)
    run = bench.runs[4]
    released_before = len(run.released)
    bench.log(f"abort schedule 4 with {released_before} of 4097 vertices released")
    bench.abort(4, keep=0.0)
    settle = await wait_drained(bench, 4, 4000)
    if settle is None:
        bench.error("rsv_busy of the aborted schedule still high 4,000 cycles into the abort")
    else:
        bench.log(f"rsv_busy of the aborted schedule fell {settle} cycles into the abort, "
                  f"{len(run.released) - released_before} releases after the abort")
        # The queued completions of the schedule drain first, so only a bound
        # well below the 3,900 edges left in the walk tells a stop from a finish.
        if settle > 1000:
            bench.error(f"rsv_busy of the aborted schedule took {settle} cycles to fall; the walk did not stop")
    await bench.idle(50)
    bench.abort_clear(4)
    check_run(bench, await bench.wait_run(40, 1), 40)
    await bench.quiesce()
    bench.log("rerun the aborted schedule")
    check_run(bench, await bench.run(4), 4)
    await bench.quiesce()
    bench.finish("abort_during_wide_walk")


@cocotb.test()
async def abort_and_rerun_beside_wide_walk(dut):
    """Abort and at once rerun a schedule while another walks a 4,096-successor vertex."""
    bench = await Bench.create(dut, 29)
    wide = fan_graph(list(range(1, 4097)), "wide")
    victim = random_dag(random.Random(8), 400, name="victim")
    await bench.load(7, wide)
    await bench.load(8, victim)
    bench.hold = {(7, 0)}
    bench.offer_run(7)
    while bench.runs.get(7) is None or 0 not in bench.runs[7].released:
        await RisingEdge(dut.clk)
    bench.offer_run(8)
    while bench.runs.get(8) is None or len(bench.runs[8].completed) < 60:
        await RisingEdge(dut.clk)
    bench.hold = set()
    bench.complete(7, 0, "xp", 0)
    await bench.idle(30)
    bench.log(f"abort schedule 8 with {len(bench.runs[8].completed)} of 400 completed, schedule 7 walking")
    bench.abort(8)
    settle = await wait_drained(bench, 8, 8000)
    if settle is None:
        bench.error("rsv_busy of the aborted schedule still high 8,000 cycles into the abort")
    else:
        bench.log(f"rsv_busy of schedule 8 fell {settle} cycles into the abort")
    bench.abort_clear(8)
    check_run(bench, await bench.run(8), 8)
    check_run(bench, await bench.wait_run(7, 1), 7)
    await bench.quiesce()
    for number in range(2):
        check_run(bench, await bench.run(8), 8)
    await bench.quiesce()
    bench.finish("abort_and_rerun_beside_wide_walk")


async def measure_updates(bench, handles, label):
    """Run 8 loaded NOP trees at once and count counter updates per cycle.

    Every edge, root span included, is one counter decrement. Vertices without
    successors are held until every vertex has been released, so the window
    from the first run accepted to the last release holds every update. The
    held completions are then returned and the runs finish.
    """
    graphs = [bench.loaded[handle].graph for handle in handles]
    bench.hold |= {(handle, v) for handle in handles for v in range(bench.loaded[handle].graph.n)
                   if not bench.loaded[handle].graph.succ[v]}
    bench.busy_cycles = []
    for handle in handles:
        bench.offer_run(handle)
    numbers = [bench.loaded[handle].runs_offered for handle in handles]
    start_wait = bench.cycle
    while True:
        runs = [bench.runs.get(handle) for handle in handles]
        if all(run is not None and run.number == number and len(run.released) == graph.n
               for run, number, graph in zip(runs, numbers, graphs)):
            break
        if bench.cycle - start_wait > 40000:
            bench.error(f"{label}: not every vertex released after 40,000 cycles")
            return None, runs
        await RisingEdge(bench.dut.clk)
    updates = sum(len(graph.edges) for graph in graphs)
    start = min(run.start for run in runs)
    end = max(max(run.released.values()) for run in runs)
    window = end - start + 1
    busy = len([c for c in bench.busy_cycles if start <= c <= end])
    rate = updates / window
    bench.log(f"{label}: {updates} counter updates from the first run accepted (cycle {start}) to the last "
              f"release (cycle {end}), {window} cycles: {rate:.3f} updates per cycle "
              f"({busy} of those cycles with rsv_busy set)")
    if rate < UPDATE_TARGET:
        bench.error(f"{label}: {rate:.3f} counter updates per cycle, target {UPDATE_TARGET}")
    return rate, runs


@cocotb.test()
async def update_rate(dut):
    """Counter updates per cycle with 8 schedules of NOP trees of in-degree 1."""
    bench = await Bench.create(dut, 31)
    rng = random.Random(31)
    bench.ldr_gap = 0.0
    bench.policy = bench.nop_policy
    sets = [
        ("8 binary NOP trees of 1,024", list(range(8)), [binary_tree(1024) for _ in range(8)]),
        ("8 random NOP trees of 1,024", list(range(8, 16)), [random_tree(rng, 1024) for _ in range(8)]),
    ]
    for _, handles, graphs in sets:
        for handle, graph in zip(handles, graphs):
            await bench.load(handle, graph)
    await bench.quiesce()
    figures = []
    pending = []
    for label, handles, _ in sets:
        rate, runs = await measure_updates(bench, handles, label)
        figures.append((label, rate))
        pending.extend((handle, run) for handle, run in zip(handles, runs) if run is not None)
        await bench.idle(50)
    bench.log("complete the held leaves and finish the runs")
    await finish_fans(bench, pending)
    for label, handles, _ in sets:
        figures.append((f"{label}, rerun with every completion returned at once", await measure_full(bench, handles, label)))
    for label, rate in figures:
        bench.log(f"update rate {label}: {rate if rate is None else round(rate, 3)} (target {UPDATE_TARGET})")
    bench.finish("update_rate")


async def measure_full(bench, handles, label):
    """Rerun loaded NOP trees with every completion returned the cycle after its release.

    The window runs from the first run accepted to the later of the last
    rsv_run_done and the last cycle with rsv_busy set.
    """
    graphs = [bench.loaded[handle].graph for handle in handles]
    bench.hold = set()
    bench.busy_cycles = []
    for handle in handles:
        bench.offer_run(handle)
    numbers = [bench.loaded[handle].runs_offered for handle in handles]
    runs = [await bench.wait_run(handle, number) for handle, number in zip(handles, numbers)]
    await bench.quiesce()
    if any(run is None or run.done is None for run in runs):
        bench.error(f"{label} rerun: not every run finished")
        return None
    for handle, run in zip(handles, runs):
        check_run(bench, run, handle)
    updates = sum(len(graph.edges) for graph in graphs)
    start = min(run.start for run in runs)
    last_done = max(run.done for run in runs)
    end = max([c for c in bench.busy_cycles if c >= start] + [last_done])
    rate = updates / (end - start + 1)
    bench.log(f"{label} rerun: {updates} counter updates from the first run accepted (cycle {start}) to the "
              f"last run done or rsv_busy (cycle {end}): {rate:.3f} updates per cycle")
    if rate < UPDATE_TARGET:
        bench.error(f"{label} rerun: {rate:.3f} counter updates per cycle, target {UPDATE_TARGET}")
    return rate
