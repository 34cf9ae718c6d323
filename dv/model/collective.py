"""Runs of loaded schedules on several engines joined by a transport."""

from collections import deque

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
