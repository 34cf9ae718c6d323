"""Resolver smoke tests: load graphs, run them, check releases against a graph model."""

import collections
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

VBLOCK = 16
EBLOCK = 64
BLOCKS = 1088
PORTS = ("dsp", "snd", "rcv", "xp", "mov")
EPOCH_LAST = 255


class Graph:
    """Successor lists by vertex index; the root span lists vertices without predecessors."""

    def __init__(self, succ, root=None):
        self.n = len(succ)
        self.succ = succ
        self.indeg = [0] * self.n
        self.preds = [[] for _ in range(self.n)]
        for vertex, targets in enumerate(succ):
            for target in targets:
                self.indeg[target] += 1
                self.preds[target].append(vertex)
        self.root = root if root is not None else [v for v in range(self.n) if self.indeg[v] == 0]
        self.edges = list(self.root) + [t for targets in succ for t in targets]
        self.starts = []
        position = len(self.root)
        for targets in succ:
            self.starts.append(position)
            position += len(targets)


def random_dag(rng, n, wide=0):
    """Random DAG with duplicates, sinks and a few wide vertices."""
    succ = []
    for vertex in range(n):
        later = n - vertex - 1
        if later == 0:
            succ.append([])
            continue
        count = rng.choice([0, 1, 1, 2, 2, 3, 5])
        if wide and rng.random() < 0.05:
            count = wide
        targets = [rng.randrange(vertex + 1, n) for _ in range(count)]
        if targets and rng.random() < 0.2:
            targets.append(targets[-1])
        succ.append(targets)
    return Graph(succ)


def random_tree(rng, n):
    """In-degree 1 tree rooted at vertex 0."""
    succ = [[] for _ in range(n)]
    for vertex in range(1, n):
        succ[rng.randrange(max(0, vertex - 16), vertex)].append(vertex)
    return Graph(succ)


class Loaded:
    """A graph placed in physical vertex and edge blocks."""

    def __init__(self, handle, graph, vblocks, eblocks):
        self.handle = handle
        self.graph = graph
        self.vblocks = vblocks
        self.eblocks = eblocks
        self.vphys = [vblocks[v // VBLOCK] * VBLOCK + v % VBLOCK for v in range(graph.n)]
        self.logical = {p: v for v, p in enumerate(self.vphys)}

    def ephys(self, index):
        return self.eblocks[index // EBLOCK] * EBLOCK + index % EBLOCK

    def transactions(self, rng, split=0.3):
        graph = self.graph
        txns = [
            {"sched_wr": (self.handle, graph.n, self.ephys(0), len(graph.root))},
        ]
        for vertex in range(graph.n):
            count = len(graph.succ[vertex])
            start = self.ephys(graph.starts[vertex]) if count else 0
            txns.append({"vtx_wr": (self.vphys[vertex], self.handle, start, count)})
        for index in range(len(self.eblocks) - 1):
            txns.append({"link_wr": (self.eblocks[index], self.eblocks[index + 1])})
        for index, target in enumerate(graph.edges):
            edge = (self.ephys(index), self.vphys[target])
            indeg = self.vphys[target]
            if rng.random() < split:
                txns.append({"edge_wr": edge})
                txns.append({"indeg": indeg})
            else:
                txns.append({"edge_wr": edge, "indeg": indeg})
        return txns


class Run:
    def __init__(self, loaded, number):
        self.loaded = loaded
        self.number = number
        self.released = {}
        self.completed = {}
        self.done = None


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.free_v = list(range(BLOCKS))
        self.free_e = list(range(BLOCKS))
        self.rng.shuffle(self.free_v)
        self.rng.shuffle(self.free_e)
        self.loaded = {}
        self.owner = {}
        self.runs = {}
        self.run_count = collections.Counter()
        self.requested = collections.Counter()
        self.ldr_q = collections.deque()
        self.ldr_cur = None
        self.ldr_fire = False
        self.model_indeg = {}
        self.expect_ack = collections.deque()
        self.port_q = {p: collections.deque() for p in PORTS}
        self.port_cur = {p: None for p in PORTS}
        self.port_fire = {p: False for p in PORTS}
        self.expect_taken = collections.deque()
        self.run_q = collections.deque()
        self.run_cur = None
        self.run_fire = False
        self.run_accept_cycle = {}
        self.rewrite_ready = False
        self.rewrite_fire = False
        self.rewrite_busy = False
        self.rewrites = 0
        self.aborting = 0
        self.busy = 0
        self.release_log = []
        self.accept_log = []
        self.errors = []
        self.policy = self.default_policy

    # setup

    @classmethod
    async def create(cls, dut, seed):
        bench = cls(dut, seed)
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        bench.idle_inputs()
        dut.rst_n.value = 0
        for _ in range(5):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        cocotb.start_soon(bench.loop())
        return bench

    def idle_inputs(self):
        dut = self.dut
        for name in (
            "ldr_sched_wr_valid",
            "ldr_vtx_wr_valid",
            "ldr_edge_wr_valid",
            "ldr_link_wr_valid",
            "ldr_indeg_valid",
            "ldr_cnt_wr_valid",
            "ldr_rewrite_ready",
            "ldr_rewrite_done",
            "hq_run_valid",
            "abt_aborting",
        ):
            getattr(dut, name).value = 0
        for port in PORTS:
            getattr(dut, f"{port}_cpl_valid").value = 0
            getattr(dut, f"{port}_cpl_sched").value = 0
            getattr(dut, f"{port}_cpl_vertex").value = 0

    def error(self, text):
        self.dut._log.error(text)
        self.errors.append(text)

    # graph placement

    def load(self, handle, graph, split=0.3):
        vcount = (graph.n + VBLOCK - 1) // VBLOCK
        ecount = max(1, (len(graph.edges) + EBLOCK - 1) // EBLOCK)
        vblocks = [self.free_v.pop() for _ in range(vcount)]
        eblocks = [self.free_e.pop() for _ in range(ecount)]
        if handle in self.loaded:
            self.unload(handle)
        loaded = Loaded(handle, graph, vblocks, eblocks)
        self.loaded[handle] = loaded
        for vertex, phys in enumerate(loaded.vphys):
            self.owner[phys] = (handle, vertex)
        self.ldr_q.extend(loaded.transactions(self.rng, split))
        return loaded

    def unload(self, handle):
        loaded = self.loaded.pop(handle)
        for phys in loaded.vphys:
            self.owner.pop(phys, None)
        self.free_v.extend(loaded.vblocks)
        self.free_e.extend(loaded.eblocks)

    def start_run(self, handle):
        self.requested[handle] += 1
        self.run_q.append(handle)
        return self.requested[handle]

    def current(self, handle):
        """The latest requested run of `handle`, once it has started."""
        run = self.runs.get(handle)
        if run is None or run.number != self.requested[handle]:
            return None
        return run

    def default_policy(self, handle, vertex):
        return self.rng.choice(PORTS), self.rng.randrange(0, 6)

    def complete(self, handle, vertex, port="dsp", delay=0):
        phys = self.loaded[handle].vphys[vertex]
        self.port_q[port].append((self.cycle + 1 + delay, handle, phys))

    # cycle loop: drive after each edge, sample once values settle

    async def loop(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            self.drive()
            await ReadOnly()
            self.sample()

    def drive(self):
        dut = self.dut
        rng = self.rng

        # loader
        if self.ldr_fire:
            self.ldr_cur = None
        dut.ldr_rewrite_done.value = 0
        if self.ldr_cur is None and self.ldr_q and rng.random() < 0.9:
            txn = self.ldr_q.popleft()
            if "rewrite_done" in txn:
                dut.ldr_rewrite_done.value = 1
                self.rewrite_busy = False
            else:
                self.ldr_cur = txn
        txn = self.ldr_cur or {}
        dut.ldr_sched_wr_valid.value = int("sched_wr" in txn)
        if "sched_wr" in txn:
            handle, count, start, root = txn["sched_wr"]
            dut.ldr_sched_wr_handle.value = handle
            dut.ldr_sched_wr_vertex_count.value = count
            dut.ldr_sched_wr_root_start.value = start
            dut.ldr_sched_wr_root_count.value = root
        dut.ldr_vtx_wr_valid.value = int("vtx_wr" in txn)
        if "vtx_wr" in txn:
            vertex, handle, start, count = txn["vtx_wr"]
            dut.ldr_vtx_wr_vertex.value = vertex
            dut.ldr_vtx_wr_sched.value = handle
            dut.ldr_vtx_wr_edge_start.value = start
            dut.ldr_vtx_wr_edge_count.value = count
        dut.ldr_link_wr_valid.value = int("link_wr" in txn)
        if "link_wr" in txn:
            dut.ldr_link_wr_block.value, dut.ldr_link_wr_next.value = txn["link_wr"]
        dut.ldr_edge_wr_valid.value = int("edge_wr" in txn)
        if "edge_wr" in txn:
            dut.ldr_edge_wr_addr.value, dut.ldr_edge_wr_vertex.value = txn["edge_wr"]
        dut.ldr_indeg_valid.value = int("indeg" in txn)
        if "indeg" in txn:
            dut.ldr_indeg_vertex.value = txn["indeg"]
        dut.ldr_cnt_wr_valid.value = int("cnt_wr" in txn)
        if "cnt_wr" in txn:
            dut.ldr_cnt_wr_vertex.value = txn["cnt_wr"]

        # rewrite handshake
        dut.ldr_rewrite_ready.value = int(self.rewrite_ready)

        # run starts
        if self.run_fire:
            self.run_cur = None
        if self.run_cur is None and self.run_q:
            self.run_cur = self.run_q.popleft()
        dut.hq_run_valid.value = int(self.run_cur is not None)
        if self.run_cur is not None:
            dut.hq_run_handle.value = self.run_cur

        # completion ports
        for port in PORTS:
            if self.port_fire[port]:
                self.port_cur[port] = None
            queue = self.port_q[port]
            if self.port_cur[port] is None and queue and queue[0][0] <= self.cycle:
                self.port_cur[port] = queue.popleft()
            cur = self.port_cur[port]
            getattr(dut, f"{port}_cpl_valid").value = int(cur is not None)
            if cur is not None:
                getattr(dut, f"{port}_cpl_sched").value = cur[1]
                getattr(dut, f"{port}_cpl_vertex").value = cur[2]

        dut.abt_aborting.value = self.aborting

    def sample(self):
        dut = self.dut
        cycle = self.cycle

        # loader transfers
        self.ldr_fire = self.ldr_cur is not None and int(dut.rsv_ldr_ready.value) == 1
        if self.ldr_fire:
            txn = self.ldr_cur
            if "vtx_wr" in txn:
                self.model_indeg[txn["vtx_wr"][0]] = 0
            if "indeg" in txn:
                vertex = txn["indeg"]
                self.model_indeg[vertex] = self.model_indeg.get(vertex, 0) + 1
                self.expect_ack.append((vertex, self.model_indeg[vertex] == 1))
        if int(dut.rsv_indeg_ack_valid.value):
            if not self.expect_ack:
                self.error(f"cycle {cycle}: unexpected in-degree acknowledge")
            else:
                vertex, first = self.expect_ack.popleft()
                if int(dut.rsv_indeg_ack_first.value) != int(first):
                    self.error(f"cycle {cycle}: vertex {vertex} acknowledge first={int(dut.rsv_indeg_ack_first.value)}, expected {int(first)}")

        # rewrite handshake
        self.rewrite_fire = self.rewrite_ready and int(dut.rsv_rewrite_valid.value) == 1
        if self.rewrite_fire:
            handle = int(dut.rsv_rewrite_sched.value)
            self.rewrites += 1
            self.rewrite_ready = False
            self.rewrite_busy = True
            for phys in self.loaded[handle].vphys:
                self.ldr_q.append({"cnt_wr": phys})
            self.ldr_q.append({"rewrite_done": handle})
        elif int(dut.rsv_rewrite_valid.value) and not self.rewrite_busy:
            self.rewrite_ready = True

        # run starts
        self.run_fire = self.run_cur is not None and int(dut.rsv_run_ready.value) == 1
        if self.run_fire:
            handle = self.run_cur
            self.run_count[handle] += 1
            self.runs[handle] = Run(self.loaded[handle], self.run_count[handle])
            self.run_accept_cycle[handle] = cycle

        # completions accepted
        for port in PORTS:
            cur = self.port_cur[port]
            fire = cur is not None and int(getattr(dut, f"rsv_{port}_cpl_ready").value) == 1
            self.port_fire[port] = fire
            if fire:
                _, handle, phys = cur
                self.accept_log.append((cycle, handle, phys, port))
                run = self.runs[handle]
                vertex = run.loaded.logical[phys]
                run.completed[vertex] = cycle
                if port != "dsp":
                    self.expect_taken.append(handle)
        if int(dut.rsv_cpl_taken_valid.value):
            if not self.expect_taken:
                self.error(f"cycle {cycle}: unexpected completion taken")
            elif self.expect_taken.popleft() != int(dut.rsv_cpl_taken_sched.value):
                self.error(f"cycle {cycle}: completion taken for the wrong schedule")

        # releases
        if int(dut.rsv_release_valid.value):
            self.on_release(int(dut.rsv_release_sched.value), int(dut.rsv_release_vertex.value))

        # run done
        if int(dut.rsv_run_done_valid.value):
            handle = int(dut.rsv_run_done_handle.value)
            run = self.runs.get(handle)
            if run is None or run.done is not None:
                self.error(f"cycle {cycle}: unexpected run done for {handle}")
            elif len(run.completed) != run.loaded.graph.n:
                self.error(f"cycle {cycle}: run done for {handle} after {len(run.completed)} of {run.loaded.graph.n} completions")
            else:
                run.done = cycle

        self.busy = int(dut.rsv_busy.value)

    def on_release(self, handle, phys):
        cycle = self.cycle
        self.release_log.append((cycle, handle, phys))
        owner = self.owner.get(phys)
        if owner is None or owner[0] != handle:
            self.error(f"cycle {cycle}: release of vertex {phys} for schedule {handle}, owner {owner}")
            return
        run = self.runs.get(handle)
        vertex = owner[1]
        if run is None:
            self.error(f"cycle {cycle}: release for schedule {handle} with no run")
            return
        if vertex in run.released:
            self.error(f"cycle {cycle}: schedule {handle} vertex {vertex} released twice")
            return
        for pred in run.loaded.graph.preds[vertex]:
            if pred not in run.completed:
                self.error(f"cycle {cycle}: schedule {handle} vertex {vertex} released before predecessor {pred} completed")
        run.released[vertex] = cycle
        choice = self.policy(handle, vertex)
        if choice is not None:
            port, delay = choice
            self.complete(handle, vertex, port, delay)

    # waits and checks

    async def wait_for(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"timed out after {limit} cycles waiting for {what}")

    async def wait_loaded(self, limit=400000):
        await self.wait_for(lambda: not self.ldr_q and self.ldr_cur is None and not self.expect_ack, limit, "loader writes")

    async def wait_done(self, handles, limit=200000):
        await self.wait_for(
            lambda: all(self.current(h) is not None and self.current(h).done is not None for h in handles),
            limit,
            f"runs of {handles}",
        )

    def check_run(self, handle):
        run = self.runs[handle]
        graph = run.loaded.graph
        if len(run.released) != graph.n:
            self.error(f"schedule {handle} run {run.number}: {len(run.released)} of {graph.n} vertices released")

    def check_clean(self):
        assert not self.expect_taken, "completions taken not reported"
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"


@cocotb.test()
async def random_graphs(dut):
    """Random DAGs, loads beside runs, reruns, all five completion ports."""
    bench = await Bench.create(dut, 11)
    rng = random.Random(5)
    sizes = {0: 1, 1: 9, 2: 40, 3: 150, 4: 400}
    for handle, size in sizes.items():
        bench.load(handle, random_dag(rng, size, wide=70))
    await bench.wait_loaded()
    dut._log.info("loaded %d schedules", len(sizes))
    for number in range(2):
        for handle in sizes:
            bench.start_run(handle)
        # load another schedule while the first runs go on
        if number == 0:
            bench.load(5, random_dag(rng, 200, wide=130))
        await bench.wait_done(list(sizes))
        for handle in sizes:
            bench.check_run(handle)
        dut._log.info("pass %d: %d runs finished at cycle %d", number, len(sizes), bench.cycle)
    await bench.wait_loaded()
    bench.start_run(5)
    await bench.wait_done([5])
    bench.check_run(5)
    await bench.wait_for(lambda: bench.busy == 0, 100, "idle resolver")
    dut._log.info("random graphs: %d releases, %d completions", len(bench.release_log), len(bench.accept_log))
    bench.check_clean()


def fanout_graph(edges, order, offset):
    """Hub vertex `offset` with `edges` successor edges; the vertices before it only push its span start."""
    hub = offset
    unique = (edges + 1) // 2 if order == "duplicate" else edges
    targets = list(range(offset + 1, offset + 1 + unique))
    if order == "duplicate":
        targets = [t for t in targets for _ in range(2)][:edges]
    succ = [[] for _ in range(offset + 1 + unique)]
    succ[hub] = targets
    return Graph(succ, root=list(range(offset + 1)))


@cocotb.test()
async def fanout_latency(dut):
    """Successors of one completion released within n + 8 cycles."""
    bench = await Bench.create(dut, 12)
    held = []

    def policy(handle, vertex):
        graph = bench.loaded[handle].graph
        if vertex == hub_vertex[0]:
            return "snd", 0
        if vertex < hub_vertex[0]:
            held.append(vertex)
            return None
        return "dsp", 0

    bench.policy = policy
    hub_vertex = [0]
    results = []
    cases = [
        (0, "sequential", 0),
        (1, "sequential", 0),
        (2, "sequential", 0),
        (8, "sequential", 0),
        (9, "same_bank", 0),
        (64, "sequential", 0),
        (65, "sequential", 62),
        (70, "sequential", 63),
        (200, "same_bank", 0),
        (200, "duplicate", 0),
        (1000, "same_bank", 5),
        (4096, "sequential", 0),
        (4096, "same_bank", 0),
    ]
    for leaves, order, offset in cases:
        graph = fanout_graph(leaves, "sequential" if order == "same_bank" else order, offset)
        loaded = bench.load(0, graph, split=0.0)
        if order == "same_bank":
            # put successors of one counter bank next to each other
            hub = offset
            graph.succ[hub].sort(key=lambda t: (loaded.vphys[t] % 8, loaded.vphys[t]))
            graph.edges = list(graph.root) + [t for targets in graph.succ for t in targets]
            bench.ldr_q.clear()
            bench.ldr_q.extend(loaded.transactions(bench.rng, 0.0))
        hub_vertex[0] = offset
        held.clear()
        await bench.wait_loaded()
        bench.start_run(0)
        run_hub = offset
        await bench.wait_for(
            lambda: bench.current(0) is not None
            and run_hub in bench.current(0).completed
            and all(t in bench.current(0).released for t in graph.succ[run_hub]),
            20000,
            "hub successors",
        )
        run = bench.runs[0]
        accept = run.completed[run_hub]
        edges = len(graph.succ[run_hub])
        last = max([run.released[t] for t in graph.succ[run_hub]], default=accept)
        latency = last - accept
        start_offset = loaded.ephys(graph.starts[run_hub]) % EBLOCK if edges else 0
        results.append((edges, order, start_offset, latency))
        dut._log.info("n=%d %s span offset %d: last release %d cycles after completion, bound %d",
                      edges, order, start_offset, latency, edges + 8)
        if edges and latency > edges + 8:
            bench.error(f"n={edges} {order}: latency {latency} over {edges + 8}")
        for vertex in held:
            bench.complete(0, vertex, "rcv", 0)
        await bench.wait_done([0])
        bench.check_run(0)
        await bench.wait_for(lambda: bench.busy == 0, 100, "idle resolver")
    bench.check_clean()


@cocotb.test()
async def nop_tree_throughput(dut):
    """Eight schedules of in-degree-1 trees, completions returned at once."""
    bench = await Bench.create(dut, 13)
    rng = random.Random(7)
    bench.policy = lambda handle, vertex: ("dsp", 0)
    handles = list(range(8))
    for handle in handles:
        bench.load(handle, random_tree(rng, 700), split=0.0)
    await bench.wait_loaded()
    for handle in handles:
        bench.start_run(handle)
    await bench.wait_done(handles)
    for handle in handles:
        bench.check_run(handle)
    cycles = [c for c, _, _ in bench.release_log]
    updates = len(cycles)
    window = cycles[-1] - cycles[0] + 1
    rate = updates / window
    dut._log.info("%d updates over %d cycles from first to last release: %.3f updates per cycle",
                  updates, window, rate)
    if rate < 0.8:
        bench.error(f"update rate {rate:.3f} under 0.8")
    bench.check_clean()


@cocotb.test()
async def epoch_wrap(dut):
    """Run one schedule past epoch 255 so the counters are rewritten."""
    bench = await Bench.create(dut, 14)
    bench.policy = lambda handle, vertex: ("xp", 0)
    graph = Graph([[1, 2], [3], [3], [4, 4], []])
    bench.load(3, graph)
    bench.load(4, random_dag(random.Random(3), 30))
    await bench.wait_loaded()
    for number in range(EPOCH_LAST + 3):
        bench.start_run(3)
        if number % 50 == 0:
            bench.start_run(4)
        await bench.wait_done([3])
        bench.check_run(3)
    await bench.wait_done([4])
    dut._log.info("%d runs, %d counter rewrites", bench.run_count[3], bench.rewrites)
    if bench.rewrites != 1:
        bench.error(f"{bench.rewrites} rewrites, expected 1")
    bench.check_clean()


@cocotb.test()
async def abort_and_rerun(dut):
    """Abort a schedule in the middle of a 4,096-successor walk, then rerun it."""
    bench = await Bench.create(dut, 15)
    rng = random.Random(9)
    wide = fanout_graph(4096, "sequential", 0)
    other = random_dag(rng, 300)
    bench.load(1, wide, split=0.0)
    bench.load(2, other)
    await bench.wait_loaded()
    stalled = []

    def policy(handle, vertex):
        if handle == 1 and vertex != 0:
            stalled.append(vertex)
            return None
        return bench.rng.choice(PORTS), bench.rng.randrange(0, 4)

    bench.policy = policy
    bench.start_run(1)
    bench.start_run(2)
    await bench.wait_for(lambda: len(stalled) >= 300, 20000, "wide releases")
    first_run = bench.runs[1]
    bench.aborting = 1 << 1
    # completions that arrive while aborting are taken and dropped
    for vertex in stalled[:50]:
        bench.complete(1, vertex, "mov", 0)
    await bench.wait_for(lambda: not (bench.busy >> 1) & 1 and not bench.port_q["mov"] and bench.port_cur["mov"] is None,
                         10000, "schedule 1 drained")
    released = len(first_run.released)
    dut._log.info("schedule 1 drained after %d of %d releases", released, wide.n)
    if released >= wide.n:
        bench.error("abort did not stop the walk")
    bench.aborting = 0
    await bench.wait_done([2])
    bench.check_run(2)
    if first_run.done is not None:
        bench.error("aborted run reported done")
    bench.policy = lambda handle, vertex: ("dsp", 0)
    bench.start_run(1)
    await bench.wait_done([1])
    bench.check_run(1)
    await bench.wait_for(lambda: bench.busy == 0, 100, "idle resolver")
    bench.check_clean()
