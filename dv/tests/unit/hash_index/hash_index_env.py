"""Request driver and response checker of the hashed index testbench."""

import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from hash_index_model import INSERT, OP_NAMES, DELETE, LOOKUP, Hashes, IndexModel

KEY_W = int(os.environ.get("HIX_KEY_W", "40"))
VALUE_W = int(os.environ.get("HIX_VALUE_W", "24"))
TAG_W = int(os.environ.get("HIX_TAG_W", "8"))
LATENCY = 5
INIT_CYCLES = 1024
LIVE_KEYS = 4096


class Bench:
    """Drives the request port once per cycle and checks every response against the model."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.hashes = Hashes(KEY_W)
        self.model = IndexModel(self.hashes)
        self.queue = deque()
        self.expected = deque()
        self.current = None
        self.wait = 0
        self.gap = 0.0
        self.rst_n = 0
        self.cycle = 0
        self.tag = 0
        self.issue_cycles = []
        self.responses = 0
        self.full_responses = 0
        self.first_full = None
        self.hash_checks = 0
        self.init_cycles = None
        self.reset_release = 0
        self.last_issue = None
        self.stash_peak = 0
        self.planned = set()
        self.allow_duplicates = False

    async def start(self):
        dut = self.dut
        dut.hix_req_valid.value = 0
        dut.hix_req_op.value = 0
        dut.hix_req_key.value = 0
        dut.hix_req_value.value = 0
        dut.hix_req_tag.value = 0
        dut.rst_n.value = 0
        Clock(dut.clk, 10, unit="ns").start()
        cocotb.start_soon(self._run())
        await self.cycles(4)
        self.rst_n = 1
        self.reset_release = self.cycle + 1

    async def reset(self, length=3):
        """Assert reset for `length` cycles. Work in flight is lost, and so is the table."""
        self.rst_n = 0
        await self.cycles(length)
        self.expected.clear()
        self.model.clear()
        self.planned.clear()
        self.init_cycles = None
        self.rst_n = 1
        self.reset_release = self.cycle + 1

    def request(self, op, key, value=0, delay=0):
        """Queue a request, presented at least `delay` idle cycles after the previous one."""
        if op == INSERT:
            assert self.allow_duplicates or key not in self.planned, f"test error: duplicate insert of {key:#x}"
            self.planned.add(key)
        elif op == DELETE:
            self.planned.discard(key)
        self.queue.append((op, key, value, delay))

    async def _run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            dut.rst_n.value = self.rst_n

            if self.current is None and self.queue and self.rst_n:
                self.current = self.queue.popleft()
                self.wait = self.current[3]
                while self.gap and self.rng.random() < self.gap:
                    self.wait += 1
            present = self.current is not None and self.wait == 0
            if self.current is not None and self.wait > 0:
                self.wait -= 1
            dut.hix_req_valid.value = int(present)
            if present:
                op, key, value, _ = self.current
                dut.hix_req_op.value = op
                dut.hix_req_key.value = key
                dut.hix_req_value.value = value
                dut.hix_req_tag.value = self.tag

            await ReadOnly()
            if not self.rst_n:
                continue
            ready = int(dut.hix_req_ready.value)
            init_done = int(dut.hix_init_done.value)
            assert init_done or not ready, f"cycle {self.cycle}: ready during the init sweep"
            if init_done and self.init_cycles is None:
                self.init_cycles = self.cycle - self.reset_release

            self._check_hash()
            if int(dut.hix_rsp_valid.value):
                self._check_response()
            if present and ready:
                self._issue(op, key, value)

    def _issue(self, op, key, value):
        result = self.model.apply(op, key, value)
        self.expected.append((self.tag, op, key, value, result, self.cycle))
        self.issue_cycles.append(self.cycle)
        self.last_issue = (self.cycle, key)
        self.stash_peak = max(self.stash_peak, len(self.model.stash))
        self.tag = (self.tag + 1) % (1 << TAG_W)
        self.current = None

    def _check_hash(self):
        """Compare the hash stage with the model for the key accepted last cycle."""
        if self.last_issue is None or self.last_issue[0] != self.cycle - 1:
            return
        key = self.last_issue[1]
        got = (int(self.dut.hix_set0_s1.value), int(self.dut.hix_set1_s1.value))
        want = (self.hashes.set_of(0, key), self.hashes.set_of(1, key))
        assert got == want, f"key {key:#x}: sets {got}, model {want}"
        self.hash_checks += 1

    def _check_response(self):
        dut = self.dut
        assert self.expected, f"cycle {self.cycle}: response without a request"
        tag, op, key, value, result, issued = self.expected.popleft()
        hit, full, duplicate, old = result
        where = f"cycle {self.cycle}: {OP_NAMES[op]} {key:#x} tag {tag}"
        assert self.cycle - issued == LATENCY, f"{where}: latency {self.cycle - issued}"
        assert int(dut.hix_rsp_tag.value) == tag, f"{where}: response tag {int(dut.hix_rsp_tag.value)}"
        assert int(dut.hix_rsp_hit.value) == int(hit), f"{where}: hit {int(dut.hix_rsp_hit.value)}, model {hit}"
        assert int(dut.hix_rsp_full.value) == int(full), f"{where}: full {int(dut.hix_rsp_full.value)}, model {full}"
        assert int(dut.hix_rsp_duplicate.value) == int(duplicate), f"{where}: duplicate flag wrong"
        if hit:
            got = int(dut.hix_rsp_value.value)
            assert got == old, f"{where}: value {got:#x}, model {old:#x}"
        if full:
            self.full_responses += 1
            if self.first_full is None:
                self.first_full = len(self.model)
        self.responses += 1

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk)

    async def drain(self, limit=1_000_000):
        for _ in range(limit):
            if not self.queue and self.current is None and not self.expected:
                await self.cycles(2)
                self.planned = set(self.model.values)
                return
            await FallingEdge(self.dut.clk)
        raise AssertionError(f"requests still pending after {limit} cycles")

    async def wait_init(self):
        for _ in range(4 * INIT_CYCLES):
            if self.init_cycles is not None:
                return
            await FallingEdge(self.dut.clk)
        raise AssertionError("init_done never rose")

    def new_key(self):
        while True:
            key = self.rng.getrandbits(KEY_W)
            if key not in self.planned:
                return key

    def value(self):
        return self.rng.getrandbits(VALUE_W)

    async def fill(self, count, gap=0.0):
        self.gap = gap
        while len(self.planned) < count:
            self.request(INSERT, self.new_key(), self.value())
            if len(self.queue) > 64:
                await self.cycles(16)
        await self.drain()
