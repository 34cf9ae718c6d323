"""Runs of loaded schedules on several engines joined by a transport."""

from collections import deque
from dataclasses import dataclass

from mdo_defs import D

from .engine import ModelAmbiguity
from .operations import NotModelled
from .reduce import ELEMENT_BYTES


class Member:
    """One engine's loaded schedule as the collective run sees it."""

    def __init__(self, model, handle):
        self.model = model
        self.handle = handle
        self.schedule = model.handles[handle].schedule
        self.peer = None
        self.counters = list(self.schedule.indegree)
        self.ready = deque()
        self.completed = 0
        self.sends = []
        self.receives = []

    def local_rank(self, comm):
        return self.model.comms[comm]["rank"]


@dataclass
class Outcome:
    """One end of a run with wildcard receives.

    transfers holds (sender member, send vertex, receiver member, receive
    vertex) in the order they were taken, and writes holds (member, address,
    data) for every byte the run changes.
    """

    transfers: list
    writes: list
    finished: bool

    def pairs(self):
        return sorted(self.transfers)


class _Search:
    """Live operations and memory changes along one path of the outcome search."""

    def __init__(self, members):
        self.counters = [list(member.schedule.indegree) for member in members]
        self.completed = [0] * len(members)
        self.sends = []
        self.receives = []
        self.transfers = []
        self.writes = []

    def fork(self):
        other = _Search.__new__(_Search)
        other.counters = [list(counts) for counts in self.counters]
        other.completed = list(self.completed)
        other.sends = list(self.sends)
        other.receives = list(self.receives)
        other.transfers = list(self.transfers)
        other.writes = list(self.writes)
        return other


class CollectiveRun:
    """Predicts the memory of every engine after one run of each member.

    A SEND and a RECV or RECV_REDUCE meet when the receive's communicator
    is the send's, its rank is the sender's local rank and its tag is the
    send's tag. Both complete when they meet, and the receiver's memory
    takes the sender's data, combined with the operand for RECV_REDUCE.
    The posting order of receives with no dependency path between them is
    free, so a send that two posted receives accept, or a receive that two
    posted sends satisfy, raises ModelAmbiguity.
    """

    def __init__(self, members, peers):
        self.members = list(members)
        for member, peer in zip(self.members, peers):
            member.peer = peer
        self.transfers = []

    def run(self):
        """Run every member to the end; return True when all finished."""
        for member in self.members:
            self._count(member, member.schedule.root())
        progress = True
        while progress:
            progress = False
            for member in self.members:
                while member.ready:
                    self._release(member, member.ready.popleft())
                    progress = True
            if self._match():
                progress = True
        return all(member.completed == member.schedule.vertex_count for member in self.members)

    def _count(self, member, successors):
        for successor in successors:
            member.counters[successor] -= 1
            if member.counters[successor] == 0:
                member.ready.append(successor)

    def _complete(self, member, vertex):
        member.completed += 1
        self._count(member, member.schedule.successors(vertex))

    def _release(self, member, vertex):
        operation = member.schedule.operations[vertex]
        if operation.opcode == D.OPC_NOP:
            self._complete(member, vertex)
        elif operation.opcode == D.OPC_COPY:
            memory = member.model.memory
            memory.write(operation.addr_b, memory.read(operation.addr_a, operation.length))
            self._complete(member, vertex)
        elif operation.opcode == D.OPC_SEND:
            member.sends.append(vertex)
        elif operation.opcode in (D.OPC_RECV, D.OPC_RECV_REDUCE):
            if operation.any_source or operation.any_tag:
                raise NotModelled("wildcard receives")
            member.receives.append(vertex)
        else:
            raise NotModelled(f"opcode {operation.opcode} in a collective run")

    def _accepts(self, receiver, receive, sender, send):
        return (
            receive.comm == send.comm
            and receive.peer == sender.peer
            and send.peer == receiver.peer
            and receive.rank == sender.local_rank(send.comm)
            and receive.tag == send.tag
        )

    def _match(self):
        found = []
        for receiver in self.members:
            for vertex in receiver.receives:
                receive = receiver.schedule.operations[vertex]
                offers = [
                    (sender, index)
                    for sender in self.members
                    for index in sender.sends
                    if self._accepts(receiver, receive, sender, sender.schedule.operations[index])
                ]
                if len(offers) > 1:
                    raise ModelAmbiguity(f"receive {vertex} of peer {receiver.peer} accepts {len(offers)} posted sends")
                if offers:
                    found.append((receiver, vertex, *offers[0]))
        taken = {}
        for receiver, vertex, sender, index in found:
            key = (id(sender), index)
            if key in taken:
                raise ModelAmbiguity(f"send {index} of peer {sender.peer} is accepted by two posted receives")
            taken[key] = True
        for receiver, vertex, sender, index in found:
            self._transfer(receiver, vertex, sender, index)
        return bool(found)

    def _transfer(self, receiver, vertex, sender, index):
        receive = receiver.schedule.operations[vertex]
        send = sender.schedule.operations[index]
        receiver.receives.remove(vertex)
        sender.sends.remove(index)
        element = ELEMENT_BYTES[receive.fmt]
        if send.length > receive.length or (receive.opcode == D.OPC_RECV_REDUCE and send.length % element):
            raise NotModelled("truncated receive in a collective run")
        data = sender.model.memory.read(send.addr_a, send.length)
        if receive.opcode == D.OPC_RECV_REDUCE:
            operand = receiver.model.memory.read(receive.addr_a, send.length)
            data = receiver.model.engines.reducer.combine(receive.fmt, receive.op, receive.saturate, operand, data)
        receiver.model.memory.write(receive.addr_b, data)
        self.transfers.append((sender.peer, index, receiver.peer, vertex, send.length))
        self._complete(sender, index)
        self._complete(receiver, vertex)

    # Runs with wildcard receives

    def outcomes(self, posted_before=(), first_arrival=(), limit=50_000):
        """Every end of the run that the matching rules allow; a list of Outcome.

        A receive takes any live send that it accepts, in any order, because
        the posting order of operations with no dependency path between them,
        and the arrival order of their messages, are free. Two kinds of facts
        that a test establishes narrow this. A pair of posted_before, each
        operation given as (member index, vertex), says that the first receive
        was posted before the second, so the second takes no send that the
        first accepts while the first is posted. An entry (receiver member,
        earlier send, later send) of first_arrival says that the earlier send
        was announced to the receiver first while the receives that accept it
        were posted, so no receive that accepts both takes the later send while
        the earlier one is unmatched. Paths that reach the same set of
        transfers are searched once, which assumes that the receives of one run
        write disjoint bytes unless a dependency path orders them.
        """
        start = _Search(self.members)
        for index, member in enumerate(self.members):
            self._release_all(start, index, member.schedule.root())
        seen = set()
        ends = {}
        stack = [start]
        while stack:
            state = stack.pop()
            key = frozenset(state.transfers)
            if key in seen:
                continue
            seen.add(key)
            if len(seen) > limit:
                raise ModelAmbiguity(f"more than {limit} states in the outcome search")
            pairs = self._eligible(state, posted_before, first_arrival)
            if not pairs:
                finished = all(state.completed[index] == member.schedule.vertex_count for index, member in enumerate(self.members))
                ends[key] = Outcome(list(state.transfers), list(state.writes), finished)
                continue
            for receive, send in pairs:
                branch = state.fork()
                self._take(branch, receive, send)
                stack.append(branch)
        return list(ends.values())

    def _operation(self, member_index, vertex):
        return self.members[member_index].schedule.operations[vertex]

    def _takes(self, receive, send):
        """The receive (member, vertex) accepts the send (member, vertex)."""
        receiver = self.members[receive[0]]
        sender = self.members[send[0]]
        want = self._operation(*receive)
        have = self._operation(*send)
        return (
            want.comm == have.comm
            and have.peer == receiver.peer
            and (want.any_source or (want.peer == sender.peer and want.rank == sender.local_rank(have.comm)))
            and (want.any_tag or want.tag == have.tag)
        )

    def _eligible(self, state, posted_before, first_arrival):
        pairs = []
        for receive in state.receives:
            for send in state.sends:
                if not self._takes(receive, send):
                    continue
                if any(late == receive and early in state.receives and self._takes(early, send) for early, late in posted_before):
                    continue
                if any(
                    receiver == receive[0] and later == send and earlier in state.sends and self._takes(receive, earlier)
                    for receiver, earlier, later in first_arrival
                ):
                    continue
                pairs.append((receive, send))
        return pairs

    def _read(self, state, member_index, addr, length):
        """Memory of a member as the search path has changed it."""
        data = bytearray(self.members[member_index].model.memory.read(addr, length))
        for index, start, written in state.writes:
            if index != member_index:
                continue
            low = max(addr, start)
            high = min(addr + length, start + len(written))
            if low < high:
                data[low - addr : high - addr] = written[low - start : high - start]
        return bytes(data)

    def _release_all(self, state, member_index, successors):
        member = self.members[member_index]
        ready = deque()
        for successor in successors:
            state.counters[member_index][successor] -= 1
            if state.counters[member_index][successor] == 0:
                ready.append(successor)
        while ready:
            vertex = ready.popleft()
            operation = member.schedule.operations[vertex]
            if operation.opcode in (D.OPC_NOP, D.OPC_COPY):
                if operation.opcode == D.OPC_COPY:
                    data = self._read(state, member_index, operation.addr_a, operation.length)
                    state.writes.append((member_index, operation.addr_b, data))
                state.completed[member_index] += 1
                for successor in member.schedule.successors(vertex):
                    state.counters[member_index][successor] -= 1
                    if state.counters[member_index][successor] == 0:
                        ready.append(successor)
            elif operation.opcode == D.OPC_SEND:
                state.sends.append((member_index, vertex))
            elif operation.opcode in (D.OPC_RECV, D.OPC_RECV_REDUCE):
                state.receives.append((member_index, vertex))
            else:
                raise NotModelled(f"opcode {operation.opcode} in a collective run")

    def _take(self, state, receive, send):
        state.receives.remove(receive)
        state.sends.remove(send)
        want = self._operation(*receive)
        have = self._operation(*send)
        if have.length > want.length or (want.opcode == D.OPC_RECV_REDUCE and have.length % ELEMENT_BYTES[want.fmt]):
            raise NotModelled("truncated receive in a collective run")
        data = self._read(state, send[0], have.addr_a, have.length)
        if want.opcode == D.OPC_RECV_REDUCE:
            operand = self._read(state, receive[0], want.addr_a, have.length)
            data = self.members[receive[0]].model.engines.reducer.combine(want.fmt, want.op, want.saturate, operand, data)
        state.writes.append((receive[0], want.addr_b, data))
        state.transfers.append((send[0], send[1], receive[0], receive[1]))
        state.completed[send[0]] += 1
        state.completed[receive[0]] += 1
        self._release_all(state, send[0], self.members[send[0]].schedule.successors(send[1]))
        self._release_all(state, receive[0], self.members[receive[0]].schedule.successors(receive[1]))
