"""Testbench models around mdo_mover: memory, clients and a reduce stand-in."""

import random

import numpy as np
from cocotb.triggers import RisingEdge

BEAT = 128
FULL_STRB = (1 << BEAT) - 1
OKAY = 0
SLVERR = 2


def beats_of(nbytes):
    return (nbytes + BEAT - 1) // BEAT


def tail_strb(nbytes):
    rem = nbytes % BEAT
    return FULL_STRB if rem == 0 else (1 << rem) - 1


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
        self._idle()

    def _idle(self):
        d = self.dut
        d.m_axi_arready.value = 0
        d.m_axi_awready.value = 0
        d.m_axi_wready.value = 0
        d.m_axi_rvalid.value = 0
        d.m_axi_rid.value = 0
        d.m_axi_rdata.value = 0
        d.m_axi_rresp.value = 0
        d.m_axi_rlast.value = 0
        d.m_axi_bvalid.value = 0
        d.m_axi_bid.value = 0
        d.m_axi_bresp.value = 0

    def fail(self, text):
        self.errors.append(text)

    def write(self, addr, data):
        self.mem[addr:addr + len(data)] = data

    def read(self, addr, length):
        return bytes(self.mem[addr:addr + length])

    def _hit(self, ranges, addr):
        return any(lo <= addr < hi for lo, hi in ranges)

    async def run(self):
        d = self.dut
        while True:
            await RisingEdge(d.clk)
            self.cycle += 1
            self._sample()
            self._drive()

    def _sample(self):
        d = self.dut
        # read address
        if int(d.m_axi_arready.value) and int(d.m_axi_arvalid.value):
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
        if self.r_current is not None and int(d.m_axi_rready.value):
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
        if int(d.m_axi_awready.value) and int(d.m_axi_awvalid.value):
            awid = int(d.m_axi_awid.value)
            addr = int(d.m_axi_awaddr.value)
            length = int(d.m_axi_awlen.value) + 1
            if addr % BEAT or (addr % 2048) + length * BEAT > 2048 or length > 16:
                self.fail(f"AW 0x{addr:x} len {length} crosses 2 KB or is unaligned")
            self.aw_queue.append({"id": awid, "addr": addr, "len": length, "beats": []})
            self.aw_count += 1
            self.writes_open += 1
            self.max_writes = max(self.max_writes, self.writes_open)
        if int(d.m_axi_wready.value) and int(d.m_axi_wvalid.value):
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
        if self.b_current is not None and int(d.m_axi_bready.value):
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
            raw = data.to_bytes(BEAT, "little")
            for k in range(BEAT):
                if (strb >> k) & 1:
                    self.mem[addr + k] = raw[k]
        due = self.cycle + self.write_latency + self.rng.randint(0, self.jitter)
        self.b_pending.append({"id": burst["id"], "due": due, "resp": SLVERR if error else OKAY})

    def _drive(self):
        d = self.dut
        rng = self.rng
        d.m_axi_arready.value = int(rng.random() < self.ar_ready_p)
        d.m_axi_awready.value = int(rng.random() < self.aw_ready_p)
        d.m_axi_wready.value = int(rng.random() < self.w_ready_p)
        if self.r_current is None:
            ready = [i for i in self.read_order if self.reads[i]["due"] <= self.cycle]
            if ready:
                self.r_current = rng.choice(ready) if self.reorder else ready[0]
        if self.r_current is not None:
            burst = self.reads[self.r_current]
            addr = burst["addr"] + burst["next"] * BEAT
            d.m_axi_rvalid.value = 1
            d.m_axi_rid.value = self.r_current
            d.m_axi_rdata.value = int.from_bytes(self.read(addr, BEAT), "little")
            d.m_axi_rresp.value = SLVERR if self._hit(self.read_errors, addr) else OKAY
            d.m_axi_rlast.value = int(burst["next"] == burst["len"] - 1)
        else:
            d.m_axi_rvalid.value = 0
        if self.b_current is None:
            ready = [b for b in self.b_pending if b["due"] <= self.cycle]
            if ready:
                self.b_current = rng.choice(ready) if self.reorder else ready[0]
        if self.b_current is not None:
            d.m_axi_bvalid.value = 1
            d.m_axi_bid.value = self.b_current["id"]
            d.m_axi_bresp.value = self.b_current["resp"]
        else:
            d.m_axi_bvalid.value = 0


class ReadClient:
    """Streaming read client (hq or ldr): requests in order, beats checked in order."""

    def __init__(self, dut, prefix, ready_p=1.0, seed=2):
        self.dut = dut
        self.prefix = prefix
        self.requests = []
        self.sent = 0
        self.beats = []
        self.ready_p = ready_p
        self.rng = random.Random(seed)
        getattr(dut, f"{prefix}_rd_req_valid").value = 0
        getattr(dut, f"{prefix}_rd_req_addr").value = 0
        getattr(dut, f"{prefix}_rd_req_bytes").value = 0
        getattr(dut, f"{prefix}_rd_ready").value = 0

    def request(self, addr, nbytes):
        self.requests.append((addr, nbytes))

    async def run(self):
        d = self.dut
        p = self.prefix
        req_valid = getattr(d, f"{p}_rd_req_valid")
        req_ready = getattr(d, f"mov_{p}_rd_req_ready")
        out_valid = getattr(d, f"mov_{p}_rd_valid")
        out_ready = getattr(d, f"{p}_rd_ready")
        while True:
            await RisingEdge(d.clk)
            if int(req_valid.value) and int(req_ready.value):
                self.sent += 1
            if int(out_valid.value) and int(out_ready.value):
                self.beats.append((int(getattr(d, f"mov_{p}_rd_data").value),
                                   int(getattr(d, f"mov_{p}_rd_last").value),
                                   int(getattr(d, f"mov_{p}_rd_error").value)))
            if self.sent < len(self.requests):
                addr, nbytes = self.requests[self.sent]
                req_valid.value = 1
                getattr(d, f"{p}_rd_req_addr").value = addr
                getattr(d, f"{p}_rd_req_bytes").value = nbytes
            else:
                req_valid.value = 0
            out_ready.value = int(self.rng.random() < self.ready_p)

    def expected_beats(self):
        return sum(beats_of(n) for _, n in self.requests)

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
        dut.hq_wr_req_valid.value = 0
        dut.hq_wr_req_addr.value = 0
        dut.hq_wr_req_bytes.value = 0
        dut.hq_wr_valid.value = 0
        dut.hq_wr_data.value = 0
        dut.hq_wr_strb.value = 0
        dut.hq_wr_last.value = 0

    def write(self, addr, beats):
        """beats: list of (data int, strobe int)."""
        self.writes.append((addr, beats))

    async def run(self):
        d = self.dut
        req_i = 0
        beat_queue = []
        while True:
            await RisingEdge(d.clk)
            if int(d.hq_wr_req_valid.value) and int(d.mov_hq_wr_req_ready.value):
                addr, beats = self.writes[req_i]
                req_i += 1
                for j, (data, strb) in enumerate(beats):
                    beat_queue.append((data, strb, int(j == len(beats) - 1)))
            if int(d.hq_wr_valid.value) and int(d.mov_hq_wr_ready.value):
                beat_queue.pop(0)
            if int(d.mov_hq_wr_done_valid.value):
                self.done.append(int(d.mov_hq_wr_done_error.value))
            if req_i < len(self.writes):
                addr, beats = self.writes[req_i]
                d.hq_wr_req_valid.value = 1
                d.hq_wr_req_addr.value = addr
                d.hq_wr_req_bytes.value = len(beats) * BEAT
            else:
                d.hq_wr_req_valid.value = 0
            if beat_queue and not (int(d.hq_wr_valid.value) == 0 and self.rng.random() < self.gap_p):
                data, strb, last = beat_queue[0]
                d.hq_wr_valid.value = 1
                d.hq_wr_data.value = data
                d.hq_wr_strb.value = strb
                d.hq_wr_last.value = last
            else:
                d.hq_wr_valid.value = 0


class RxdSource:
    """Receive data stream from the transport: contiguous responses with gaps."""

    def __init__(self, dut, gap_p=0.0, seed=4):
        self.dut = dut
        self.responses = []
        self.gap_p = gap_p
        self.rng = random.Random(seed)
        self.wdone = []
        self.sent = 0
        for name in ("valid", "data", "last", "addr", "bytes", "sched", "owner", "id", "reduce",
                     "chunk", "format", "operator", "saturate"):
            getattr(dut, f"xp_rxd_{name}").value = 0

    def response(self, addr, data, sched=0, owner=0, ident=0, reduce=0, chunk=0):
        self.responses.append(dict(addr=addr, data=data, sched=sched, owner=owner, id=ident,
                                   reduce=reduce, chunk=chunk))

    async def run(self):
        d = self.dut
        beats = []
        for r in self.responses:
            n = beats_of(len(r["data"]))
            for i in range(n):
                chunk = r["data"][i * BEAT:(i + 1) * BEAT].ljust(BEAT, b"\0")
                beats.append((r, int.from_bytes(chunk, "little"), int(i == n - 1)))
        k = 0
        while True:
            await RisingEdge(d.clk)
            if int(d.xp_rxd_valid.value) and int(d.mov_rxd_ready.value):
                k += 1
                self.sent = k
            if int(d.mov_wdone_valid.value):
                self.wdone.append((int(d.mov_wdone_owner.value), int(d.mov_wdone_id.value),
                                   int(d.mov_wdone_error.value)))
            hold = int(d.xp_rxd_valid.value) and not int(d.mov_rxd_ready.value)
            if k < len(beats) and (hold or self.rng.random() >= self.gap_p):
                r, data, last = beats[k]
                d.xp_rxd_valid.value = 1
                d.xp_rxd_data.value = data
                d.xp_rxd_last.value = last
                d.xp_rxd_addr.value = r["addr"]
                d.xp_rxd_bytes.value = len(r["data"])
                d.xp_rxd_sched.value = r["sched"]
                d.xp_rxd_owner.value = r["owner"]
                d.xp_rxd_id.value = r["id"]
                d.xp_rxd_reduce.value = r["reduce"]
                d.xp_rxd_chunk.value = r["chunk"]
            else:
                d.xp_rxd_valid.value = 0


class ReduceStandIn:
    """Bench-only reduce datapath: INT32 lane sum, fixed latency, user passed beside."""

    def __init__(self, dut, latency=6):
        self.dut = dut
        self.latency = latency
        self.pipe = [None] * latency
        dut.red_out_valid.value = 0
        dut.red_out_data.value = 0
        dut.red_out_user.value = 0

    @staticmethod
    def combine(a, b):
        x = np.frombuffer(a.to_bytes(BEAT, "little"), dtype=np.uint32)
        y = np.frombuffer(b.to_bytes(BEAT, "little"), dtype=np.uint32)
        return int.from_bytes((x + y).astype(np.uint32).tobytes(), "little")

    async def run(self):
        d = self.dut
        while True:
            await RisingEdge(d.clk)
            entry = None
            if int(d.mov_red_valid.value):
                entry = (self.combine(int(d.mov_red_data_a.value), int(d.mov_red_data_b.value)),
                         int(d.mov_red_user.value))
            self.pipe.append(entry)
            out = self.pipe.pop(0)
            d.red_out_valid.value = int(out is not None)
            if out is not None:
                d.red_out_data.value = out[0]
                d.red_out_user.value = out[1]
