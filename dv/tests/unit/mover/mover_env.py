"""Testbench models around mdo_mover: memory, clients and a reduce stand-in."""

import random

import cocotb
import numpy as np
from cocotb.triggers import Event, RisingEdge
from cocotb.utils import get_sim_time

BEAT = 128
FULL_STRB = (1 << BEAT) - 1
OKAY = 0
SLVERR = 2


def beats_of(nbytes):
    return (nbytes + BEAT - 1) // BEAT


def tail_strb(nbytes):
    rem = nbytes % BEAT
    return FULL_STRB if rem == 0 else (1 << rem) - 1


class Port:
    """A bench-driven input that is written only when its value changes."""

    __slots__ = ("handle", "value")

    def __init__(self, handle, value=0):
        self.handle = handle
        self.value = value
        handle.value = value

    def set(self, value):
        if value != self.value:
            self.value = value
            self.handle.value = value


class CycleLoop:
    """Steps every model once per rising edge from one coroutine and wakes waiters.

    A model or waiter added during an edge that the loop has not yet handled
    starts at the edge after it, as a coroutine started there would.
    """

    def __init__(self, dut):
        self.clk = dut.clk
        self.cycle = 0
        self.steps = []
        self.pending = []
        self.waiters = []
        self.handled_at = get_sim_time()
        self.task = cocotb.start_soon(self._run())

    def _now(self):
        """Edges handled so far, counting the current one if it is still to come."""
        return self.cycle if get_sim_time() == self.handled_at else self.cycle + 1

    def start(self, *steps):
        for step in steps:
            self.pending.append((self._now(), step))

    def stop(self):
        self.steps = []
        self.pending = []

    async def wait(self, condition, limit, what):
        """Return at the first edge where `condition` holds; fail after `limit` edges."""
        waiter = [condition, self._now(), limit, Event(), False]
        self.waiters.append(waiter)
        await waiter[3].wait()
        if not waiter[4]:
            raise AssertionError(f"timeout waiting for {what}")

    async def cycles(self, count):
        """Return after `count` rising edges."""
        waiter = [None, self._now(), count, Event(), True]
        self.waiters.append(waiter)
        await waiter[3].wait()

    async def _run(self):
        edge = RisingEdge(self.clk)
        while True:
            await edge
            self.cycle += 1
            cycle = self.cycle

            # admit models started before this edge
            if self.pending:
                ready = [item for item in self.pending if item[0] < cycle]
                self.pending = [item for item in self.pending if item[0] >= cycle]
                self.steps += [step for _, step in ready]

            # check waiters against the state of the previous edge
            if self.waiters:
                keep = []
                for waiter in self.waiters:
                    condition, base, limit, event, _ = waiter
                    if base >= cycle:
                        keep.append(waiter)
                    elif condition is not None and condition():
                        waiter[4] = True
                        event.set()
                    elif cycle - base >= limit:
                        event.set()
                    else:
                        keep.append(waiter)
                self.waiters = keep

            for step in self.steps:
                step()
            self.handled_at = get_sim_time()


def random_bytes(seed, count):
    """Bytes equal to `count` calls of random.Random(seed).getrandbits(8), built at once."""
    _, internal, _ = random.Random(seed).getstate()
    generator = np.random.MT19937()
    generator.state = {
        "bit_generator": "MT19937",
        "state": {"key": np.array(internal[:-1], dtype=np.uint32), "pos": internal[-1]},
    }
    return (generator.random_raw(count) >> 24).astype(np.uint8).tobytes()


class AxiMemory:
    """AXI4 subordinate with per-request latency, out-of-order and interleaved
    read data, out-of-order B, random ready on AR/AW/W and SLVERR injection."""

    def __init__(self, dut, size=1 << 21, read_latency=20, write_latency=10, jitter=0,
                 reorder=True, interleave=True, ar_ready=1.0, aw_ready=1.0, w_ready=1.0,
                 seed=1):
        self.dut = dut
        self.mem = bytearray(size)
        self.read_latency = read_latency
        self.write_latency = write_latency
        self.jitter = jitter
        self.reorder = reorder
        self.interleave = interleave
        self.ar_ready_p = ar_ready
        self.aw_ready_p = aw_ready
        self.w_ready_p = w_ready
        self.rng = random.Random(seed)
        self.read_errors = []
        self.write_errors = []
        self.cycle = 0
        self.reads = {}
        self.read_order = []
        self.aw_queue = []
        self.w_beats = []
        self.b_pending = []
        self.r_current = None
        self.b_current = None
        self.r_beats = 0
        self.max_reads = 0
        self.max_writes = 0
        self.writes_open = 0
        self.ar_count = 0
        self.aw_count = 0
        self.errors = []

        # bench-driven inputs, idle
        d = dut
        self.arready = Port(d.m_axi_arready)
        self.awready = Port(d.m_axi_awready)
        self.wready = Port(d.m_axi_wready)
        self.rvalid = Port(d.m_axi_rvalid)
        self.rid = Port(d.m_axi_rid)
        self.rdata = Port(d.m_axi_rdata)
        self.rresp = Port(d.m_axi_rresp)
        self.rlast = Port(d.m_axi_rlast)
        self.bvalid = Port(d.m_axi_bvalid)
        self.bid = Port(d.m_axi_bid)
        self.bresp = Port(d.m_axi_bresp)

        # outputs sampled every edge
        self.arvalid = d.m_axi_arvalid
        self.rready = d.m_axi_rready
        self.awvalid = d.m_axi_awvalid
        self.wvalid = d.m_axi_wvalid
        self.bready = d.m_axi_bready

    def fail(self, text):
        self.errors.append(text)

    def write(self, addr, data):
        self.mem[addr:addr + len(data)] = data

    def read(self, addr, length):
        return bytes(self.mem[addr:addr + length])

    def _hit(self, ranges, addr):
        return any(lo <= addr < hi for lo, hi in ranges)

    def step(self):
        self.cycle += 1
        self._sample()
        self._drive()

    def _sample(self):
        d = self.dut
        # read address
        if self.arready.value and int(self.arvalid.value):
            arid = int(d.m_axi_arid.value)
            addr = int(d.m_axi_araddr.value)
            length = int(d.m_axi_arlen.value) + 1
            if int(d.m_axi_arsize.value) != 7 or int(d.m_axi_arburst.value) != 1:
                self.fail(f"AR size/burst wrong for id {arid}")
            if addr % BEAT or (addr % 2048) + length * BEAT > 2048 or length > 16:
                self.fail(f"AR 0x{addr:x} len {length} crosses 2 KB or is unaligned")
            if arid in self.reads:
                self.fail(f"AR id {arid} reused while outstanding")
            due = self.cycle + self.read_latency + self.rng.randint(0, self.jitter)
            self.reads[arid] = {"addr": addr, "len": length, "next": 0, "due": due}
            self.read_order.append(arid)
            self.ar_count += 1
            self.max_reads = max(self.max_reads, len(self.reads))
        # read data
        if self.r_current is not None and int(self.rready.value):
            arid = self.r_current
            burst = self.reads[arid]
            burst["next"] += 1
            self.r_beats += 1
            if burst["next"] == burst["len"]:
                del self.reads[arid]
                self.read_order.remove(arid)
                self.r_current = None
            elif self.interleave:
                self.r_current = None
        # write address and data
        if self.awready.value and int(self.awvalid.value):
            awid = int(d.m_axi_awid.value)
            addr = int(d.m_axi_awaddr.value)
            length = int(d.m_axi_awlen.value) + 1
            if addr % BEAT or (addr % 2048) + length * BEAT > 2048 or length > 16:
                self.fail(f"AW 0x{addr:x} len {length} crosses 2 KB or is unaligned")
            self.aw_queue.append({"id": awid, "addr": addr, "len": length, "beats": []})
            self.aw_count += 1
            self.writes_open += 1
            self.max_writes = max(self.max_writes, self.writes_open)
        if self.wready.value and int(self.wvalid.value):
            self.w_beats.append((int(d.m_axi_wdata.value), int(d.m_axi_wstrb.value),
                                 int(d.m_axi_wlast.value)))
        while self.aw_queue and self.w_beats:
            burst = self.aw_queue[0]
            data, strb, last = self.w_beats.pop(0)
            burst["beats"].append((data, strb))
            n = len(burst["beats"])
            if bool(last) != (n == burst["len"]):
                self.fail(f"WLAST on beat {n} of {burst['len']} (id {burst['id']})")
            if n == burst["len"]:
                self.aw_queue.pop(0)
                self._commit(burst)
        # write response
        if self.b_current is not None and int(self.bready.value):
            self.b_pending.remove(self.b_current)
            self.b_current = None
            self.writes_open -= 1

    def _commit(self, burst):
        error = False
        for i, (data, strb) in enumerate(burst["beats"]):
            addr = burst["addr"] + i * BEAT
            if self._hit(self.write_errors, addr):
                error = True
                continue
            if strb == FULL_STRB:
                self.mem[addr:addr + BEAT] = data.to_bytes(BEAT, "little")
                continue
            raw = data.to_bytes(BEAT, "little")
            for k in range(BEAT):
                if (strb >> k) & 1:
                    self.mem[addr + k] = raw[k]
        due = self.cycle + self.write_latency + self.rng.randint(0, self.jitter)
        self.b_pending.append({"id": burst["id"], "due": due, "resp": SLVERR if error else OKAY})

    def _drive(self):
        rng = self.rng
        self.arready.set(int(rng.random() < self.ar_ready_p))
        self.awready.set(int(rng.random() < self.aw_ready_p))
        self.wready.set(int(rng.random() < self.w_ready_p))
        if self.r_current is None:
            ready = [i for i in self.read_order if self.reads[i]["due"] <= self.cycle]
            if ready:
                self.r_current = rng.choice(ready) if self.reorder else ready[0]
        if self.r_current is not None:
            burst = self.reads[self.r_current]
            addr = burst["addr"] + burst["next"] * BEAT
            self.rvalid.set(1)
            self.rid.set(self.r_current)
            self.rdata.set(int.from_bytes(self.mem[addr:addr + BEAT], "little"))
            self.rresp.set(SLVERR if self._hit(self.read_errors, addr) else OKAY)
            self.rlast.set(int(burst["next"] == burst["len"] - 1))
        else:
            self.rvalid.set(0)
        if self.b_current is None:
            ready = [b for b in self.b_pending if b["due"] <= self.cycle]
            if ready:
                self.b_current = rng.choice(ready) if self.reorder else ready[0]
        if self.b_current is not None:
            self.bvalid.set(1)
            self.bid.set(self.b_current["id"])
            self.bresp.set(self.b_current["resp"])
        else:
            self.bvalid.set(0)


class ReadClient:
    """Streaming read client (hq or ldr): requests in order, beats checked in order."""

    def __init__(self, dut, prefix, ready_p=1.0, seed=2):
        self.dut = dut
        self.prefix = prefix
        self.requests = []
        self.sent = 0
        self.beats = []
        self.total_beats = 0
        self.ready_p = ready_p
        self.rng = random.Random(seed)
        self.req_valid = Port(getattr(dut, f"{prefix}_rd_req_valid"))
        self.req_addr = Port(getattr(dut, f"{prefix}_rd_req_addr"))
        self.req_bytes = Port(getattr(dut, f"{prefix}_rd_req_bytes"))
        self.out_ready = Port(getattr(dut, f"{prefix}_rd_ready"))
        self.req_ready = getattr(dut, f"mov_{prefix}_rd_req_ready")
        self.out_valid = getattr(dut, f"mov_{prefix}_rd_valid")
        self.out_data = getattr(dut, f"mov_{prefix}_rd_data")
        self.out_last = getattr(dut, f"mov_{prefix}_rd_last")
        self.out_error = getattr(dut, f"mov_{prefix}_rd_error")

    def request(self, addr, nbytes):
        self.requests.append((addr, nbytes))
        self.total_beats += beats_of(nbytes)

    def step(self):
        if self.req_valid.value and int(self.req_ready.value):
            self.sent += 1
        if self.out_ready.value and int(self.out_valid.value):
            self.beats.append((int(self.out_data.value), int(self.out_last.value),
                               int(self.out_error.value)))
        if self.sent < len(self.requests):
            addr, nbytes = self.requests[self.sent]
            self.req_valid.set(1)
            self.req_addr.set(addr)
            self.req_bytes.set(nbytes)
        else:
            self.req_valid.set(0)
        self.out_ready.set(int(self.rng.random() < self.ready_p))

    def expected_beats(self):
        return self.total_beats

    def done(self):
        return len(self.beats) == self.total_beats

    def check(self, image, error_ranges=()):
        """Compare the delivered beats against `image` (memory at request time)."""
        problems = []
        k = 0
        for addr, nbytes in self.requests:
            n = beats_of(nbytes)
            erred = any(lo < addr + n * BEAT and addr < hi for lo, hi in error_ranges)
            for i in range(n):
                if k >= len(self.beats):
                    problems.append(f"{self.prefix}: missing beat {i} of 0x{addr:x}")
                    return problems
                data, last, error = self.beats[k]
                k += 1
                if last != (i == n - 1):
                    problems.append(f"{self.prefix}: last wrong on beat {i} of 0x{addr:x}")
                if error != int(erred):
                    problems.append(f"{self.prefix}: error flag {error} on 0x{addr:x}")
                want = int.from_bytes(image[addr + i * BEAT:addr + (i + 1) * BEAT], "little")
                if not erred and data != want:
                    problems.append(f"{self.prefix}: data wrong on beat {i} of 0x{addr:x}")
        if k != len(self.beats):
            problems.append(f"{self.prefix}: {len(self.beats) - k} extra beats")
        return problems


class HqWriter:
    """hq write client: request, then its beats; done pulses counted in order."""

    def __init__(self, dut, gap_p=0.0, seed=3):
        self.dut = dut
        self.writes = []
        self.done = []
        self.gap_p = gap_p
        self.rng = random.Random(seed)
        self.req_index = 0
        self.beat_queue = []
        self.req_valid = Port(dut.hq_wr_req_valid)
        self.req_addr = Port(dut.hq_wr_req_addr)
        self.req_bytes = Port(dut.hq_wr_req_bytes)
        self.valid = Port(dut.hq_wr_valid)
        self.data = Port(dut.hq_wr_data)
        self.strb = Port(dut.hq_wr_strb)
        self.last = Port(dut.hq_wr_last)

    def write(self, addr, beats):
        """beats: list of (data int, strobe int)."""
        self.writes.append((addr, beats))

    def step(self):
        d = self.dut
        beat_queue = self.beat_queue
        if self.req_valid.value and int(d.mov_hq_wr_req_ready.value):
            addr, beats = self.writes[self.req_index]
            self.req_index += 1
            for j, (data, strb) in enumerate(beats):
                beat_queue.append((data, strb, int(j == len(beats) - 1)))
        if self.valid.value and int(d.mov_hq_wr_ready.value):
            beat_queue.pop(0)
        if int(d.mov_hq_wr_done_valid.value):
            self.done.append(int(d.mov_hq_wr_done_error.value))
        if self.req_index < len(self.writes):
            addr, beats = self.writes[self.req_index]
            self.req_valid.set(1)
            self.req_addr.set(addr)
            self.req_bytes.set(len(beats) * BEAT)
        else:
            self.req_valid.set(0)
        if beat_queue and not (self.valid.value == 0 and self.rng.random() < self.gap_p):
            data, strb, last = beat_queue[0]
            self.valid.set(1)
            self.data.set(data)
            self.strb.set(strb)
            self.last.set(last)
        else:
            self.valid.set(0)


class RxdSource:
    """Receive data stream from the transport: contiguous responses with gaps."""

    FIELDS = ("addr", "bytes", "sched", "owner", "id", "reduce", "chunk")

    def __init__(self, dut, gap_p=0.0, seed=4):
        self.dut = dut
        self.responses = []
        self.gap_p = gap_p
        self.rng = random.Random(seed)
        self.wdone = []
        self.sent = 0
        self.beats = None
        self.ports = {name: Port(getattr(dut, f"xp_rxd_{name}"))
                      for name in ("valid", "data", "last") + self.FIELDS}
        for name in ("format", "operator", "saturate"):
            getattr(dut, f"xp_rxd_{name}").value = 0
        # no receive holds a chunk in this bench
        dut.rcv_chunk_hold.value = 0

    def response(self, addr, data, sched=0, owner=0, ident=0, reduce=0, chunk=0):
        self.responses.append(dict(addr=addr, data=data, sched=sched, owner=owner, id=ident,
                                   reduce=reduce, chunk=chunk))

    def _prepare(self):
        """Build every beat as ints once, when the stream starts."""
        self.beats = []
        for r in self.responses:
            n = beats_of(len(r["data"]))
            fields = (r["addr"], len(r["data"]), r["sched"], r["owner"], r["id"], r["reduce"],
                      r["chunk"])
            for i in range(n):
                chunk = r["data"][i * BEAT:(i + 1) * BEAT].ljust(BEAT, b"\0")
                self.beats.append((fields, int.from_bytes(chunk, "little"), int(i == n - 1)))

    def step(self):
        d = self.dut
        ports = self.ports
        valid = ports["valid"]
        if self.beats is None:
            self._prepare()
        hold = False
        if valid.value:
            if int(d.mov_rxd_ready.value):
                self.sent += 1
            else:
                hold = True
        if int(d.mov_wdone_valid.value):
            self.wdone.append((int(d.mov_wdone_owner.value), int(d.mov_wdone_id.value),
                               int(d.mov_wdone_error.value)))
        if self.sent < len(self.beats) and (hold or self.rng.random() >= self.gap_p):
            fields, data, last = self.beats[self.sent]
            valid.set(1)
            ports["data"].set(data)
            ports["last"].set(last)
            for name, value in zip(self.FIELDS, fields):
                ports[name].set(value)
        else:
            valid.set(0)


def lane_sum(a, b):
    """INT32 lane-wise sum of two beats, modulo 2**32 in each lane."""
    x = np.frombuffer(a.to_bytes(BEAT, "little"), dtype=np.uint32)
    y = np.frombuffer(b.to_bytes(BEAT, "little"), dtype=np.uint32)
    return int.from_bytes((x + y).astype(np.uint32).tobytes(), "little")


class ReduceStandIn:
    """Bench-only reduce datapath: INT32 lane sum, fixed latency, user passed beside."""

    def __init__(self, dut, latency=6):
        self.dut = dut
        self.latency = latency
        self.pipe = [None] * latency
        self.out_valid = Port(dut.red_out_valid)
        self.out_data = Port(dut.red_out_data)
        self.out_user = Port(dut.red_out_user)

    combine = staticmethod(lane_sum)

    def step(self):
        d = self.dut
        entry = None
        if int(d.mov_red_valid.value):
            entry = (lane_sum(int(d.mov_red_data_a.value), int(d.mov_red_data_b.value)),
                     int(d.mov_red_user.value))
        self.pipe.append(entry)
        out = self.pipe.pop(0)
        self.out_valid.set(int(out is not None))
        if out is not None:
            self.out_data.set(out[0])
            self.out_user.set(out[1])
