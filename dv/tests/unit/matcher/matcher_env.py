"""Port drivers, result checker and measurements of the tag matcher testbench."""

import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from matcher_model import MatcherModel

SEQ_W = int(os.environ.get("MATCHER_SEQ_W", "24"))
SLOT_COUNT = 4096
INIT_BOUND = 4096
DECISION_BOUND = 24
ISSUE_GAP = 4
STORE_ENTRIES = 512

PORT_FIELDS = {
    "post": ("slot", "sched", "comm", "rank", "tag", "any_source", "any_tag"),
    "match": ("comm", "rank", "tag", "id"),
    "unpost": ("slot",),
}


class Port:
    """One valid/ready request port, fed from a queue or, when that is empty, a source callback."""

    def __init__(self, dut, name):
        self.dut = dut
        self.name = name
        self.valid = getattr(dut, f"rcv_{name}_valid")
        self.ready = getattr(dut, f"mat_{name}_ready")
        self.fields = {field: getattr(dut, f"rcv_{name}_{field}") for field in PORT_FIELDS[name]}
        self.queue = deque()
        self.source = None
        self.current = None
        self.wait = 0
        self.gap = 0.0
        self.arrival = None

    def clear(self):
        self.queue.clear()
        self.current = None
        self.wait = 0
        self.arrival = None

    def idle(self):
        return self.current is None and not self.queue

    def drive(self, rng, running):
        """Present the next request, if any, and return it when it is presented this cycle."""
        if self.current is None and running:
            if self.queue:
                self.current = self.queue.popleft()
            elif self.source is not None:
                self.current = self.source()
            if self.current is not None:
                self.wait = self.current.get("delay", 0)
                while self.gap and rng.random() < self.gap:
                    self.wait += 1
        present = self.current is not None and self.wait == 0
        if self.current is not None and self.wait > 0:
            self.wait -= 1
        self.valid.value = int(present)
        if present:
            for field, handle in self.fields.items():
                handle.value = int(self.current.get(field, 0))
        return self.current if present else None


class Bench:
    """Drives the three request ports and checks every result against the model in acceptance order."""

    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = MatcherModel(SEQ_W, store_entries=STORE_ENTRIES)
        self.ports = {name: Port(dut, name) for name in PORT_FIELDS}
        self.expected_posts = deque()
        self.expected_decisions = deque()
        self.rst_n = 0
        self.cycle = 0
        self.reset_release = 0
        self.init_cycles = None
        self.last_accept = None
        self.accept_log = []
        self.accepted = {name: 0 for name in PORT_FIELDS}
        self.results = {"post_ok": 0, "post_back": 0, "found": 0, "missed": 0}
        self.decision_cycles = []
        self.latencies = []
        self.post_log = []
        self.decision_log = []
        self.next_id = 0
        self.reserved = set()

    async def start(self):
        dut = self.dut
        for port in self.ports.values():
            port.valid.value = 0
            for handle in port.fields.values():
                handle.value = 0
        dut.rst_n.value = 0
        Clock(dut.clk, 10, unit="ns").start()
        cocotb.start_soon(self._run())
        await self.cycles(4)
        self.rst_n = 1
        self.reset_release = self.cycle + 1

    async def reset(self, length=3, keep_requests=False):
        """Assert reset for `length` cycles. Results in flight and the posted receives are lost."""
        self.rst_n = 0
        await self.cycles(length)
        self.expected_posts.clear()
        self.expected_decisions.clear()
        self.model.clear()
        self.reserved.clear()
        if not keep_requests:
            for port in self.ports.values():
                port.clear()
        self.init_cycles = None
        self.rst_n = 1
        self.reset_release = self.cycle + 1

    # request helpers
    def post(self, slot, comm, rank, tag, any_source=0, any_tag=0, delay=0, sched=0):
        self.ports["post"].queue.append(
            dict(slot=slot, sched=sched, comm=comm, rank=rank, tag=tag, any_source=any_source, any_tag=any_tag,
                 delay=delay))

    def match(self, comm, rank, tag, delay=0):
        self.ports["match"].queue.append(dict(comm=comm, rank=rank, tag=tag, id=self.take_id(), delay=delay))

    def unpost(self, slot, delay=0):
        self.ports["unpost"].queue.append(dict(slot=slot, delay=delay))

    def take_id(self):
        value = self.next_id
        self.next_id = (self.next_id + 1) % 256
        return value

    # cycle loop
    async def _run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            dut.rst_n.value = self.rst_n
            presented = {name: port.drive(self.rng, bool(self.rst_n)) for name, port in self.ports.items()}

            await ReadOnly()
            if not self.rst_n:
                continue
            init_done = int(dut.mat_init_done.value)
            readies = {name: int(port.ready.value) for name, port in self.ports.items()}
            if not init_done:
                assert not any(readies.values()), f"cycle {self.cycle}: ready during the init sweep"
                assert not int(dut.mat_post_done_valid.value), f"cycle {self.cycle}: post result during init"
                assert not int(dut.mat_decision_valid.value), f"cycle {self.cycle}: decision during init"
                assert self.cycle - self.reset_release < INIT_BOUND, "init sweep longer than its bound"
                continue
            if self.init_cycles is None:
                self.init_cycles = self.cycle - self.reset_release

            if presented["match"] is not None and self.ports["match"].arrival is None:
                self.ports["match"].arrival = self.cycle
            self._check_results()

            taken = [name for name in PORT_FIELDS if presented[name] is not None and readies[name]]
            assert len(taken) <= 1, f"cycle {self.cycle}: {taken} accepted together"
            if taken:
                if self.last_accept is not None:
                    assert self.cycle - self.last_accept >= ISSUE_GAP, \
                        f"cycle {self.cycle}: issue {self.cycle - self.last_accept} cycles after the last"
                self.last_accept = self.cycle
                self._accept(taken[0], presented[taken[0]])

    def _accept(self, name, item):
        port = self.ports[name]
        self.accepted[name] += 1
        self.accept_log.append((name, self.cycle))
        if name == "post":
            ok = self.model.post(item["slot"], item["comm"], item["rank"], item["tag"], bool(item["any_source"]),
                                 bool(item["any_tag"]))
            self.reserved.discard(item["slot"])
            self.expected_posts.append((item, ok, self.cycle))
        elif name == "match":
            slot = self.model.match(item["comm"], item["rank"], item["tag"])
            self.expected_decisions.append((item, slot, port.arrival))
            port.arrival = None
        else:
            self.model.unpost(item["slot"])
        port.current = None

    def _check_results(self):
        dut = self.dut
        if int(dut.mat_post_done_valid.value):
            assert self.expected_posts, f"cycle {self.cycle}: post result without a post"
            item, ok, _ = self.expected_posts.popleft()
            got_ok = int(dut.mat_post_done_ok.value)
            got_slot = int(dut.mat_post_done_slot.value)
            where = f"cycle {self.cycle}: post slot {item['slot']} comm {item['comm']} rank {item['rank']} tag {item['tag']:#x}"
            assert got_slot == item["slot"], f"{where}: result names slot {got_slot}"
            assert got_ok == int(ok), f"{where}: ok {got_ok}, model {int(ok)}"
            self.results["post_ok" if ok else "post_back"] += 1
            self.post_log.append((item["slot"], bool(ok)))
        if int(dut.mat_decision_valid.value):
            assert self.expected_decisions, f"cycle {self.cycle}: decision without a request"
            item, slot, arrival = self.expected_decisions.popleft()
            got_found = int(dut.mat_decision_found.value)
            got_id = int(dut.mat_decision_id.value)
            where = f"cycle {self.cycle}: match id {item['id']} comm {item['comm']} rank {item['rank']} tag {item['tag']:#x}"
            assert got_id == item["id"], f"{where}: decision id {got_id}"
            assert got_found == int(slot is not None), f"{where}: found {got_found}, model slot {slot}"
            if slot is not None:
                got_slot = int(dut.mat_decision_slot.value)
                assert got_slot == slot, f"{where}: slot {got_slot}, model {slot}"
                self.results["found"] += 1
            else:
                self.results["missed"] += 1
            latency = self.cycle - arrival
            assert latency <= DECISION_BOUND, f"{where}: latency {latency} cycles"
            self.latencies.append(latency)
            self.decision_cycles.append(self.cycle)
            self.decision_log.append((item["id"], slot))

    # waiting
    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk)

    async def wait_init(self):
        for _ in range(2 * INIT_BOUND):
            if self.init_cycles is not None:
                return
            await FallingEdge(self.dut.clk)
        raise AssertionError("mat_init_done never rose")

    async def drain(self, limit=2_000_000):
        """Wait until every queued request is accepted and every result has been checked."""
        for _ in range(limit):
            if all(port.idle() for port in self.ports.values()) and not self.expected_posts \
                    and not self.expected_decisions:
                await self.cycles(2)
                return
            await FallingEdge(self.dut.clk)
        raise AssertionError(f"requests still pending after {limit} cycles")

    # slot bookkeeping for generated traffic
    def free_slot(self):
        """Pick a slot that is neither posted nor waiting to be posted."""
        for _ in range(64):
            slot = self.rng.randrange(SLOT_COUNT)
            if slot not in self.model.live and slot not in self.reserved:
                self.reserved.add(slot)
                return slot
        for slot in range(SLOT_COUNT):
            if slot not in self.model.live and slot not in self.reserved:
                self.reserved.add(slot)
                return slot
        return None

    def log_measurements(self, label, first_decision=0):
        """Log decisions per cycle and request-to-decision latency since `first_decision`."""
        cycles = self.decision_cycles[first_decision:]
        latencies = self.latencies[first_decision:]
        if len(cycles) < 2:
            return None, None
        rate = (len(cycles) - 1) / (cycles[-1] - cycles[0])
        self.dut._log.info(
            "%s: %d decisions, %.3f decisions per cycle (one per %.2f cycles), latency min %d mean %.1f max %d",
            label, len(cycles), rate, 1 / rate, min(latencies), sum(latencies) / len(latencies), max(latencies))
        return rate, max(latencies)
