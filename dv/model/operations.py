"""Execution of released operations by class."""

from mdo_defs import D


class NotModelled(Exception):
    """The operation needs a part of the engine the model does not cover yet."""


class OperationEngines:
    """Runs one released vertex and reports whether it completes.

    NOP completes in the dispatcher and COPY moves host bytes. SEND, RECV,
    RECV_REDUCE, PUT and GET go through the rendezvous protocol and the
    transport, which the model does not cover yet: they raise NotModelled,
    so a caller never gets a prediction for a schedule that uses them.
    """

    def __init__(self, memory, reducer=None):
        self.memory = memory
        self.reducer = reducer

    def execute(self, handle, operation):
        if operation.opcode == D.OPC_NOP:
            return True
        if operation.opcode == D.OPC_COPY:
            data = self.memory.read(operation.addr_a, operation.length)
            self.memory.write(operation.addr_b, data)
            return True
        if operation.opcode == D.OPC_SEND:
            return self.send(handle, operation)
        if operation.opcode in (D.OPC_RECV, D.OPC_RECV_REDUCE):
            return self.receive(handle, operation)
        if operation.opcode in (D.OPC_PUT, D.OPC_GET):
            return self.one_sided(handle, operation)
        raise NotModelled(f"opcode {operation.opcode}")

    # Rendezvous send: post a slot, announce SND_RDY, complete on FIN
    def send(self, handle, operation):
        raise NotModelled("SEND dispatch and the rendezvous protocol")

    # Rendezvous receive: post to the matcher, RCV_RDY, RDMA reads, reduce, FIN
    def receive(self, handle, operation):
        raise NotModelled("RECV dispatch, matching and reduction")

    # One-sided RDMA write or read through the transport
    def one_sided(self, handle, operation):
        raise NotModelled("PUT and GET through the transport")
