"""Four engines of mdo_quad_top joined through the transport model."""

import logging
import random

import cocotb

from mdo_clock import ClockCycles
from mdo_defs import D, error_name, status_name
from mdo_env import SQ_BASE, TopEnv
from mdo_ring import SQE_BYTES, run
from mdo_transport import EngineTransport, Fabric, pauses
from model.protocol import STALE, Communicator, EngineScoreboard

RANKS = 4

# Transport peer numbers differ from ranks, so a rank used as a peer shows up
PEER_BASE = 20


def peer_of(rank):
    return PEER_BASE + rank


class RankView:
    """One engine of the quad top under the port names of mdo_coe_top.

    Attribute r<n>_<port> of the quad top reads as <port>, so TopEnv, the
    AXI models and EngineTransport drive one rank as they drive a single
    engine.
    """

    def __init__(self, dut, rank):
        self._dut = dut
        self._prefix = f"r{rank}_"
        self._name = f"{dut._name}.r{rank}"
        self._log = logging.getLogger(f"cocotb.{self._name}")

    def __getattr__(self, name):
        if name.startswith("__"):
            raise AttributeError(name)
        return getattr(self._dut, self._prefix + name)

    def __dir__(self):
        return [name[len(self._prefix) :] for name in dir(self._dut) if name.startswith(self._prefix)]


class Gate:
    """Stands in front of one endpoint and keeps the messages of held sources in order."""

    def __init__(self, endpoint):
        self.endpoint = endpoint
        self.memory = endpoint.memory
        self.held = {}

    def deliver(self, src, message):
        if src in self.held:
            self.held[src].append(message)
        else:
            self.endpoint.deliver(src, message)

    def hold(self, src):
        self.held.setdefault(src, [])

    def release(self, src):
        """Deliver what was held from src, in its order, and pass later messages at once."""
        messages = self.held.pop(src, [])
        for message in messages:
            self.endpoint.deliver(src, message)
        return len(messages)


class QuadRank:
    """One rank: its environment (registers, rings, host memory, model) and its transport."""

    def __init__(self, dut, rank, aborts=False):
        self.rank = rank
        self.peer = peer_of(rank)
        self.incarnation = 1 + rank
        self.view = RankView(dut, rank)
        self.env = TopEnv(self.view)
        self.board = EngineScoreboard(self.peer, {}, incarnation=self.incarnation, aborts=aborts)
        self.transport = None
        self.stash = {}


class QuadFabric:
    """The ranks of one test, joined by a Fabric that routes control messages
    by peer and serves RDMA reads and writes from the peer's host memory.

    Ranks not in `ranks` get no clock and stay in reset, so they cost no
    simulation time.
    """

    def __init__(
        self,
        dut,
        ranks=range(RANKS),
        seed=1,
        busy=0.2,
        axi_busy=0.2,
        control_latency=(6, 40),
        read_latency=(16, 120),
        write_latency=(16, 120),
        message_latency=(4, 40),
        memory_latency=(64, 32),
        faults=None,
        aborts=False,
    ):
        self.dut = dut
        self.log = logging.getLogger("cocotb.quad")
        self.rng = random.Random(seed)
        self.ranks = {}
        for rank in range(RANKS):
            if rank not in ranks:
                getattr(dut, f"r{rank}_clk").setimmediatevalue(0)
                getattr(dut, f"r{rank}_rst_n").setimmediatevalue(0)
        for rank in ranks:
            quad = QuadRank(dut, rank, aborts)
            quad.env.mem.read_latency, quad.env.mem.write_latency = memory_latency
            self.ranks[rank] = quad
        first = self.ranks[min(ranks)]
        self.clock = first.view.clk
        self.fabric = Fabric(self.clock, seed=seed, latency=message_latency, faults=faults)
        for rank, quad in self.ranks.items():
            env = quad.env
            streams = {"wr": env.wr_sink, "ctl": env.ctl_sink, "cpl": env.cpl_source, "ctl_in": env.ctl_source, "rxd": env.rxd_source}
            quad.transport = EngineTransport(
                quad.view,
                quad.peer,
                self.fabric,
                env.mem,
                streams=streams,
                seed=seed * 16 + rank,
                busy=busy,
                control_latency=control_latency,
                read_latency=read_latency,
                write_latency=write_latency,
            )
            quad.transport.watch(quad.board)

            # Gaps on the memory's address and write data channels
            if axi_busy:
                for channel in (env.mem.write_if.aw_channel, env.mem.write_if.w_channel, env.mem.read_if.ar_channel):
                    quad.transport.pauses.set(channel, pauses(random.Random(self.rng.random()), axi_busy))

    @property
    def cycle(self):
        return self.fabric.cycle

    def hold(self, src_rank, dst_rank):
        """Keep the control messages from one rank to another until release().

        The messages leave the source as usual and wait in front of the
        destination, in order, so the channel stays in order.
        """
        peer = peer_of(dst_rank)
        gate = self.fabric.endpoints[peer]
        if not isinstance(gate, Gate):
            gate = Gate(gate)
            self.fabric.endpoints[peer] = gate
        gate.hold(peer_of(src_rank))

    def release(self, src_rank, dst_rank):
        """Deliver the held messages of a channel; return how many there were."""
        gate = self.fabric.endpoints[peer_of(dst_rank)]
        return gate.release(peer_of(src_rank)) if isinstance(gate, Gate) else 0

    def held(self):
        """Channels still held, with their message counts."""
        found = {}
        for peer, gate in self.fabric.endpoints.items():
            if isinstance(gate, Gate):
                found.update({(src, peer): len(messages) for src, messages in gate.held.items()})
        return found

    def members(self):
        return [self.ranks[rank] for rank in sorted(self.ranks)]

    # Bring-up

    async def start(self, comm=0, comm_base=0, control_credits=64, bulk_credits=192, size=RANKS):
        """Reset every rank, set up its rings, communicator, rank map and credits."""
        tasks = [cocotb.start_soon(self._start_rank(quad, comm, comm_base, control_credits, bulk_credits, size)) for quad in self.members()]
        for task in tasks:
            await task
        self.log.info("ranks %s ready at cycle %d", sorted(self.ranks), self.cycle)

    async def _start_rank(self, quad, comm, comm_base, control_credits, bulk_credits, size):
        env = quad.env
        await env.reset()
        await env.setup_rings()
        await env.write_reg(D.REG_INCARNATION, quad.incarnation)
        await self.add_comm(quad.rank, comm, comm_base, size)
        await env.write_reg(D.REG_CTL_CREDITS, control_credits)
        await env.write_reg(D.REG_BULK_CREDITS, bulk_credits)
        await env.write_reg(D.REG_CONTROL, 1 << D.CONTROL_ENABLE_BIT | 1 << D.CONTROL_CREDIT_LOAD_BIT)
        assert quad.transport.load_credits(control_credits, bulk_credits), f"rank {quad.rank}: transport refused the credit load"

    async def add_comm(self, rank, comm, comm_base, size=RANKS):
        """Communicator entry of one rank, with ranks 0 to size - 1 mapped to their peers."""
        env = self.ranks[rank].env
        self.ranks[rank].board.comms[comm] = Communicator(rank, [peer_of(member) for member in range(size)])
        await env.set_comm(comm, size, rank, comm_base)
        for member in range(size):
            await env.set_peer(comm_base + member, peer_of(member))

    # Schedules

    async def load(self, images):
        """Load one image per rank (a dict rank -> image); return rank -> handle."""
        handles = {}
        for rank, image in sorted(images.items()):
            handles[rank] = await self.ranks[rank].env.load(image)
        return handles

    async def run(self, handles, limit=200_000):
        """Start the RUNs of every rank at once and wait for each.

        handles maps a rank to its handles (rank, handle) -> completion is returned.
        """
        cookies = {}
        for rank, group in sorted(handles.items()):
            env = self.ranks[rank].env
            for handle in group:
                cookies[(rank, handle)] = env.next_cookie()
                await self._post(env, run(handle, cookies[(rank, handle)]))
        start = self.cycle
        tasks = {}
        for rank in handles:
            wanted = [cookie for key, cookie in cookies.items() if key[0] == rank]
            tasks[rank] = cocotb.start_soon(self._wait_cookies(self.ranks[rank], wanted, limit))
        # Every rank numbers its cookies alike, so key them by rank too
        found = {}
        for rank, task in tasks.items():
            found.update({(rank, cookie): cqe for cookie, cqe in (await task).items()})
        completions = {key: found.get((key[0], cookie)) for key, cookie in cookies.items()}
        for (rank, handle), cqe in completions.items():
            if cqe is None:
                self.log.error("rank %d handle %d: RUN got no completion within %d cycles; %s", rank, handle, limit, self.state(rank))
            else:
                self.log.info("rank %d handle %d: RUN %s %s", rank, handle, status_name(cqe.status), error_name(cqe.error))
        self.log.info("runs ended %d cycles after the first RUN", self.cycle - start)
        return completions

    async def _post(self, env, command):
        """Write one submission entry outside the model and ring the doorbell."""
        await env._sq_space()
        slot = env.sq_tail % (1 << env.sq_log2)
        env.mem.write(SQ_BASE + slot * SQE_BYTES, command.encode())
        env.sq_tail = (env.sq_tail + 1) % (1 << env.sq_log2)
        await env.doorbell()

    async def _wait_cookies(self, quad, cookies, limit):
        """Completions carrying `cookies` (cookie -> entry) taken within `limit` cycles; others are kept."""
        env = quad.env
        found = {cookie: quad.stash.pop(cookie) for cookie in cookies if cookie in quad.stash}
        start = env.cycle
        while len(found) < len(cookies) and env.cycle - start < limit:
            try:
                cqe = await env.next_completion(limit - (env.cycle - start))
            except AssertionError:
                break
            await env.write_reg(D.REG_CQ_HEAD, env.cq_head)
            if cqe.cookie in cookies:
                found[cqe.cookie] = cqe
            else:
                quad.stash[cqe.cookie] = cqe
        return found

    # End of a test

    def quiet(self):
        return self.fabric.quiet() and not any(self.held().values()) and all(quad.transport.idle() for quad in self.members())

    async def settle(self, cycles=2000):
        """Let the last messages and completions pass; True once every transport is idle."""
        for _ in range(cycles // 50):
            if self.quiet():
                return True
            await ClockCycles(self.clock, 50)
        return self.quiet()

    def problems(self):
        found = list(self.fabric.violations)
        for quad in self.members():
            found += [f"rank {quad.rank} transport: {problem}" for problem in quad.transport.violations]
            found += [f"rank {quad.rank} m_axi: {problem}" for problem in quad.env.mem.violations]
            found += [f"rank {quad.rank} protocol: {problem}" for problem in quad.board.finish()]
        return found

    def state(self, rank):
        quad = self.ranks[rank]
        transport = quad.transport
        outstanding = sorted(transport.ledger.outstanding.items())
        return (
            f"cycle {self.cycle}, {len(outstanding)} work requests outstanding "
            f"{[(tag, wr.opcode, wr.peer, wr.length) for tag, wr in outstanding[:6]]}, "
            f"{transport.sent_messages} messages sent, {transport.received_messages} taken, "
            f"{len(transport.responses)} responses and {len(transport.completions)} completions queued, fabric quiet {self.fabric.quiet()}"
        )

    def expected_stale_drops(self, rank):
        """Stale drops the protocol scoreboard of a rank has seen cause."""
        return self.ranks[rank].board.expected_counters()[STALE]

    async def counters(self, rank):
        env = self.ranks[rank].env
        names = ("STALE_DROPS", "UNMATCHED_DROPS", "WR_TIMEOUTS", "ABORTS")
        return {name: await env.read_counter(getattr(D, f"CNT_{name}")) for name in names}

