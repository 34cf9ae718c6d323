"""Transport model for the engine's five stream ports."""

import heapq
import random
from collections import deque

import cocotb
from cocotb.triggers import Event, First, RisingEdge, ValueChange
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamSink, AxiStreamSource

from mdo_clock import ClockCycles
from mdo_defs import D
from model.protocol import BULK_TAGS, CONTROL_TAGS, Completion, FaultPlan, Message, WorkRequest

BEAT_BYTES = D.BEAT_BYTES
CONTROL_POOL = len(CONTROL_TAGS)
BULK_POOL = len(BULK_TAGS)


def pauses(rng, busy):
    """Endless pause flags, each set with probability busy."""
    while True:
        yield rng.random() < busy


class Pauses:
    """Pause generators of the streams on one clock, drawn by the owner's clock loop.

    cocotbext-axi runs a task per pause generator, which resumes at every
    edge. Here a short task sets a stream's first two flags as that task
    would, and then step() draws the flags of every stream, so each stream
    still gets its flags on the same edges. The generator is also recorded on
    the stream, so a bench that sets or clears a stream's generator through
    cocotbext-axi takes the stream over, and set() takes it back, as with one
    task per generator. Removing a generator leaves the last flag in place, as
    cocotbext-axi does.
    """

    def __init__(self, clock):
        self.edge = RisingEdge(clock)
        self.streams = {}
        self.joining = {}

    def set(self, stream, generator):
        """Give `stream` a new generator, or none."""
        key = id(stream)
        self.streams.pop(key, None)
        if key in self.joining:
            self.joining.pop(key).cancel()
        stream.clear_pause_generator()
        if generator is not None:
            stream._pause_generator = generator
            self.joining[key] = cocotb.start_soon(self._join(stream, generator))

    async def _join(self, stream, generator):
        if stream._pause_generator is generator:
            stream.pause = next(generator)
        await self.edge
        del self.joining[id(stream)]
        if stream._pause_generator is generator:
            stream.pause = next(generator)
            self.streams[id(stream)] = [stream, generator, get_sim_time("step")]

    def step(self):
        """Draw the flags of this edge; the owner calls it once per rising edge."""
        now = get_sim_time("step")
        taken = None
        for key, (stream, generator, joined) in self.streams.items():
            if stream._pause_generator is not generator:
                taken = (taken or []) + [key]
            # A stream that joined at this edge has its flag already
            elif joined != now:
                stream.pause = next(generator)
        for key in taken or ():
            del self.streams[key]


def response_beats(data, length):
    """RDMA read response of `length` bytes as whole beats, zero padded."""
    beats = -(-length // BEAT_BYTES)
    return bytes(data[:length]) + bytes(beats * BEAT_BYTES - length), beats


class CreditLedger:
    """Work requests outstanding per class, checked against the loaded credits."""

    def __init__(self):
        self.limits = {"control": 0, "bulk": 0}
        self.outstanding = {}
        self.violations = []
        self.issued = 0

    @staticmethod
    def kind(wr):
        return "control" if wr.opcode == D.WR_SEND_INLINE else "bulk"

    def load(self, control, bulk):
        """CREDIT_LOAD: taken only while nothing is outstanding."""
        if self.outstanding:
            return False
        self.limits = {"control": min(control, CONTROL_POOL), "bulk": min(bulk, BULK_POOL)}
        return True

    def in_use(self, kind):
        return sum(1 for wr in self.outstanding.values() if self.kind(wr) == kind)

    def issue(self, wr):
        self.issued += 1
        for problem in wr.problems():
            self.violations.append(f"work request tag {wr.tag}: {problem}")
        if wr.tag in self.outstanding:
            self.violations.append(f"tag {wr.tag} reused while outstanding")
        kind = self.kind(wr)
        if self.in_use(kind) >= self.limits[kind]:
            self.violations.append(f"{kind} work request tag {wr.tag} beyond {self.limits[kind]} credits")
        self.outstanding[wr.tag] = wr

    def complete(self, tag):
        return self.outstanding.pop(tag, None)

    def idle(self):
        return not self.outstanding


class Fabric:
    """Routes control messages between endpoints by peer number.

    Each (source, destination) channel keeps its order. Channels are served
    in random order every cycle, so messages of different peers can pass
    each other. An endpoint has deliver(source, message) and memory.
    """

    def __init__(self, clock, seed=1, latency=(4, 16), faults=None):
        self.clock = clock
        self.rng = random.Random(seed)
        self.latency = latency
        self.faults = faults or FaultPlan()
        self.endpoints = {}
        self.channels = {}
        self.cycle = 0
        self.violations = []
        self.delivered = 0
        cocotb.start_soon(self._run())

    def attach(self, peer, endpoint):
        self.endpoints[peer] = endpoint

    def memory(self, peer):
        return self.endpoints[peer].memory

    def send(self, src, dst, message):
        if dst not in self.endpoints:
            self.violations.append(f"{message} from peer {src} to unknown peer {dst}")
            return
        channel = self.channels.setdefault((src, dst), deque())
        base = self.cycle + self.rng.randint(*self.latency)
        for extra, copy in self.faults.message(src, dst, message):
            due = base + extra
            if channel:
                due = max(due, channel[-1][0])
            channel.append((due, copy))

    def quiet(self):
        return not any(self.channels.values())

    async def _run(self):
        while True:
            await RisingEdge(self.clock)
            self.cycle += 1
            ready = [key for key, channel in self.channels.items() if channel and channel[0][0] <= self.cycle]
            self.rng.shuffle(ready)
            for src, dst in ready:
                _, message = self.channels[(src, dst)].popleft()
                self.delivered += 1
                self.endpoints[dst].deliver(src, message)


class EngineTransport:
    """The transport as one engine sees it, on its five stream ports.

    Work requests are checked against the credits that load_credits() gave
    and against the tag pools. SEND_INLINE requests pair with m_axis_ctl
    beats in order and go to the fabric. RDMA reads are answered from the
    peer's memory as one contiguous response of whole beats with TLAST, then
    one completion. RDMA writes go to the peer's memory. Every work request
    gets exactly one completion, after its latency and any fault of the plan.
    With prompt_completions set, the model drives s_axis_cpl itself and
    offers each completion in the cycle after it falls due, so a completion
    due with the last beat of its response is offered in the next cycle.
    Scoreboards attached with watch() see every control message that the
    engine sends and accepts, and every read and completion.
    """

    def __init__(
        self,
        dut,
        peer,
        fabric,
        memory,
        prefix="",
        clock=None,
        reset=None,
        streams=None,
        seed=1,
        busy=0.2,
        control_latency=(6, 24),
        read_latency=(16, 64),
        write_latency=(16, 64),
        completion_gap=(1, 8),
        faults=None,
        prompt_completions=False,
    ):
        self.dut = dut
        self.peer = peer
        self.fabric = fabric
        self.memory = memory
        self.clock = clock if clock is not None else dut.clk
        self.reset = reset if reset is not None else dut.rst_n
        self.rng = random.Random(seed)
        self.control_latency = control_latency
        self.read_latency = read_latency
        self.write_latency = write_latency
        self.completion_gap = completion_gap
        self.faults = faults or fabric.faults
        self.ledger = CreditLedger()
        self.violations = self.ledger.violations
        self.scoreboards = []
        self.inline = deque()
        self.beats = deque()
        self.responses = []
        self.completions = []
        self.sequence = 0
        self.beat_tag = None
        self.prompt_completions = prompt_completions
        self.offered_completion = None
        self.sent_messages = 0
        self.received_messages = 0
        self.response_queued = Event()
        self.ports_active = True
        self.ports_idle = Event()

        streams = dict(streams or {})
        self.wr_sink = streams.get("wr") or self._sink(prefix + "m_axis_wr")
        self.ctl_sink = streams.get("ctl") or self._sink(prefix + "m_axis_ctl")
        self.cpl_source = streams.get("cpl") or self._source(prefix + "s_axis_cpl")
        self.ctl_source = streams.get("ctl_in") or self._source(prefix + "s_axis_ctl")
        self.rxd_source = streams.get("rxd") or self._source(prefix + "s_axis_rxd")
        self.ports = {name: self._signals(prefix + name) for name in ("m_axis_wr", "m_axis_ctl", "s_axis_ctl", "s_axis_cpl", "s_axis_rxd")}
        self.valids = [port["tvalid"] for port in self.ports.values()]
        self.pauses = Pauses(self.clock)
        self.set_busy(busy)

        fabric.attach(peer, self)
        cocotb.start_soon(self._monitor())
        cocotb.start_soon(self._respond())

    def _sink(self, name):
        return AxiStreamSink(AxiStreamBus.from_prefix(self.dut, name), self.clock, self.reset, reset_active_level=False)

    def _source(self, name):
        return AxiStreamSource(AxiStreamBus.from_prefix(self.dut, name), self.clock, self.reset, reset_active_level=False)

    def _signals(self, name):
        return {field: getattr(self.dut, f"{name}_{field}", None) for field in ("tvalid", "tready", "tdata", "tuser", "tlast")}

    def set_busy(self, busy):
        """Random back-pressure on the outputs and gaps on the inputs."""
        for stream in (self.wr_sink, self.ctl_sink, self.cpl_source, self.ctl_source, self.rxd_source):
            self.pauses.set(stream, pauses(random.Random(self.rng.random()), busy) if busy else None)

    def watch(self, scoreboard):
        self.scoreboards.append(scoreboard)

    def load_credits(self, control, bulk):
        """Mirror of CONTROL.CREDIT_LOAD; returns False when it is ignored."""
        return self.ledger.load(control, bulk)

    def idle(self):
        return self.ledger.idle() and not self.responses and not self.completions and self.offered_completion is None

    def flush(self):
        """Forget every work request of the engine, as the transport must at an engine reset.

        Control messages from peers still in the network are kept. Call it
        when rst_n is asserted and again before it is released, because a
        response cut off by the reset schedules its completion late.
        """
        self.inline.clear()
        self.beats.clear()
        self.responses.clear()
        self.completions.clear()
        self.ledger.outstanding.clear()
        self.ledger.limits = {"control": 0, "bulk": 0}
        self.beat_tag = None
        self.offered_completion = None
        self.rxd_source.clear()
        self.cpl_source.clear()

    @property
    def cycle(self):
        return self.fabric.cycle

    # Control messages from the fabric

    def deliver(self, src, message):
        self.ctl_source.send_nowait(AxiStreamFrame(message.to_bytes(), tuser=src))

    # Port monitor: every handshake in one place, completions before requests

    def _fired(self, name):
        port = self.ports[name]
        return int(port["tvalid"].value) == 1 and int(port["tready"].value) == 1

    async def _monitor(self):
        edge = RisingEdge(self.clock)
        cocotb.start_soon(self._watch())
        while True:
            await edge
            self.pauses.step()
            if self.ports_active:
                self._sample()
            if not self.prompt_completions:
                self._send_completions()

    async def _watch(self):
        """Mark the ports active when a valid changes after the monitor found them idle."""
        changes = [ValueChange(valid) for valid in self.valids]
        while True:
            await self.ports_idle.wait()
            self.ports_idle.clear()
            await First(*changes)
            self.ports_active = True

    def _sample(self):
        """Take this edge's handshakes; the ports go idle once no valid is high."""
        if int(self.reset.value) == 0:
            if self.prompt_completions:
                self.offered_completion = None
                self.ports["s_axis_cpl"]["tvalid"].value = 0
            return
        if self._fired("s_axis_cpl"):
            self._completion_taken(Completion.decode(int(self.ports["s_axis_cpl"]["tdata"].value)))
        if self._fired("s_axis_rxd"):
            self._beat_taken(int(self.ports["s_axis_rxd"]["tuser"].value), int(self.ports["s_axis_rxd"]["tlast"].value))
        if self._fired("m_axis_wr"):
            self._request_taken(WorkRequest.decode(int(self.ports["m_axis_wr"]["tdata"].value)))
        if self._fired("m_axis_ctl"):
            self.beats.append(Message.decode(int(self.ports["m_axis_ctl"]["tdata"].value)))
        self._pair()
        if self._fired("s_axis_ctl"):
            src = int(self.ports["s_axis_ctl"]["tuser"].value)
            message = Message.decode(int(self.ports["s_axis_ctl"]["tdata"].value))
            self.received_messages += 1
            for board in self.scoreboards:
                board.inbound(src, message)
        if self.prompt_completions:
            self._offer_completion()
        self.wr_sink.clear()
        self.ctl_sink.clear()

        # Skip the ports until a valid changes, because no handshake can come before
        if not self.prompt_completions and not any(int(valid.value) for valid in self.valids):
            self.ports_active = False
            self.ports_idle.set()

    def _send_completions(self):
        while self.completions and self.completions[0][0] <= self.cycle:
            _, _, cpl = heapq.heappop(self.completions)
            self.cpl_source.send_nowait(AxiStreamFrame(cpl.to_bytes()))

    def _offer_completion(self):
        """Drive s_axis_cpl for the next cycle: hold the offered completion until taken, then the next one due."""
        port = self.ports["s_axis_cpl"]
        if self.offered_completion is not None and self._fired("s_axis_cpl"):
            self.offered_completion = None
        if self.offered_completion is None and self.completions and self.completions[0][0] <= self.cycle:
            _, _, self.offered_completion = heapq.heappop(self.completions)
            port["tdata"].value = self.offered_completion.encode()
        port["tvalid"].value = int(self.offered_completion is not None)

    def _completion_taken(self, cpl):
        wr = self.ledger.complete(cpl.tag)
        if wr is None:
            self.violations.append(f"completion of tag {cpl.tag} that is not outstanding")
            return
        if wr.opcode == D.WR_RDMA_READ:
            for board in self.scoreboards:
                board.read_completed(cpl.tag, cpl.status)

    def _beat_taken(self, tag, last):
        if self.beat_tag is None:
            self.beat_tag = tag
        if tag != self.beat_tag:
            self.violations.append(f"beat of tag {tag} inside the response of tag {self.beat_tag}")
        if last:
            self.beat_tag = None

    def _request_taken(self, wr):
        self.ledger.issue(wr)
        if wr.opcode == D.WR_SEND_INLINE:
            self.inline.append(wr)
        elif wr.opcode == D.WR_RDMA_READ:
            for board in self.scoreboards:
                board.read_request(wr)
            self._schedule_read(wr)
        elif wr.opcode == D.WR_RDMA_WRITE:
            for board in self.scoreboards:
                if hasattr(board, "write_request"):
                    board.write_request(wr)
            self._schedule_write(wr)
        else:
            self._schedule_completion(wr, self.cycle + 1, D.CPL_STATUS_OK)

    def _pair(self):
        while self.inline and self.beats:
            wr = self.inline.popleft()
            message = self.beats.popleft()
            self.sent_messages += 1
            for board in self.scoreboards:
                board.outbound(wr.peer, message, wr)
            self.fabric.send(self.peer, wr.peer, message)
            delay, status, _ = self.faults.completion(wr)
            self._schedule_completion(wr, self.cycle + self.rng.randint(*self.control_latency) + delay, status)

    # RDMA

    def _schedule_read(self, wr):
        delay, status, with_data = self.faults.completion(wr)
        due = self.cycle + self.rng.randint(*self.read_latency) + delay
        self.sequence += 1
        heapq.heappush(self.responses, (due, self.rng.random(), self.sequence, wr, status, with_data))
        self.response_queued.set()

    def _schedule_write(self, wr):
        delay, status, _ = self.faults.completion(wr)
        due = self.cycle + self.rng.randint(*self.write_latency) + delay
        if status == D.CPL_STATUS_OK:
            data = self.memory.read(wr.local_addr, wr.length)
            self.fabric.memory(wr.peer).write(wr.remote_addr, data)
        self._schedule_completion(wr, due, status)

    def _schedule_completion(self, wr, due, status):
        self.sequence += 1
        heapq.heappush(self.completions, (due, self.sequence, Completion(wr.opcode, wr.tag, status)))

    async def _until_due(self, queue, queued):
        """Return at the first edge at which the head of the heap `queue` is due.

        Checking at every edge finds the same edge. This sleeps until the head
        is due, or until `queued` says an item went in that may be due sooner.
        """
        while True:
            queued.clear()
            if not queue:
                await queued.wait()
                continue
            if queue[0][0] <= self.cycle:
                return
            await First(queued.wait(), ClockCycles(self.clock, queue[0][0] - self.cycle))

    async def _respond(self):
        """One response at a time, chosen at random among those due."""
        edge = RisingEdge(self.clock)
        while True:
            await edge
            await self._until_due(self.responses, self.response_queued)
            due = [item for item in self.responses if item[0] <= self.cycle]
            item = min(due, key=lambda entry: entry[1])
            self.responses.remove(item)
            heapq.heapify(self.responses)
            _, _, _, wr, status, with_data = item
            if with_data:
                data, beats = response_beats(self.fabric.memory(wr.peer).read(wr.remote_addr, wr.length), wr.length)
                await self.rxd_source.send(AxiStreamFrame(data, tuser=[wr.tag] * len(data)))
                await self.rxd_source.wait()
            self._schedule_completion(wr, self.cycle + self.rng.randint(*self.completion_gap), status)

    def problems(self):
        return list(self.violations) + list(self.fabric.violations)


class PeerEndpoint:
    """An emulated peer rank on the fabric, driven by the clock.

    With `clocked` clear the endpoint starts no clock loop of its own, and
    its owner calls step() once per cycle.
    """

    def __init__(self, rank, fabric, seed=1, busy=0.3, read_latency=(16, 64), clocked=True):
        self.rank = rank
        self.fabric = fabric
        self.memory = rank.memory
        self.rng = random.Random(seed)
        self.busy = busy
        self.read_latency = read_latency
        self.reads = []
        self.hold = False
        fabric.attach(rank.peer, self)
        if clocked:
            cocotb.start_soon(self._run())

    def deliver(self, src, message):
        self.rank.deliver(src, message)

    async def _run(self):
        while True:
            await RisingEdge(self.fabric.clock)
            self.step()

    def step(self):
        if not self.hold and self.rng.random() >= self.busy:
            for dst, message in self.rank.outgoing(limit=1):
                self.fabric.send(self.rank.peer, dst, message)
        for piece in self.rank.reads():
            self.reads.append((self.fabric.cycle + self.rng.randint(*self.read_latency), piece))
        for item in [item for item in self.reads if item[0] <= self.fabric.cycle]:
            self.reads.remove(item)
            slot, gen, remote_peer, remote, local, size = item[1]
            self.rank.read_returned(slot, gen, local, self.fabric.memory(remote_peer).read(remote, size))

    def settled(self):
        return not self.rank.engine.owed and not self.reads and not self.rank.engine.transfers()
