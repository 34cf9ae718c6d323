"""Execution of released operations by class."""

from mdo_defs import D


class NotModelled(Exception):
    """The operation needs a part of the engine the model does not cover yet."""


class OperationError(Exception):
    """An error response that aborts the schedule, with its ERROR code."""

    def __init__(self, code):
        super().__init__(f"error {code:#x}")
        self.code = code


def _meets(faults, addr, length):
    """Whether a beat-aligned access of [addr, addr + length) meets a fault range."""
    low = addr // D.BEAT_BYTES * D.BEAT_BYTES
    high = -(-(addr + length) // D.BEAT_BYTES) * D.BEAT_BYTES
    return any(start < high and end > low for start, end in faults)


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
        # Read and write fault ranges that answer with an error response
        self.faults = ((), ())

    def execute(self, handle, operation):
        if operation.opcode == D.OPC_NOP:
            return True
        if operation.opcode == D.OPC_COPY:
            self._check_faults(operation)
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

    def _check_faults(self, operation):
        read_faults, write_faults = self.faults
        bad_read = _meets(read_faults, operation.addr_a, operation.length)
        bad_write = _meets(write_faults, operation.addr_b, operation.length)
        if bad_read and bad_write:
            raise NotModelled("read and write errors in one copy, whose order is free")
        if bad_read:
            raise OperationError(D.ERR_AXI_READ)
        if bad_write:
            raise OperationError(D.ERR_AXI_WRITE)

    # Rendezvous send: post a slot, announce SND_RDY, complete on FIN
    def send(self, handle, operation):
        raise NotModelled("SEND dispatch and the rendezvous protocol")

    # Rendezvous receive: post to the matcher, RCV_RDY, RDMA reads, reduce, FIN
    def receive(self, handle, operation):
        raise NotModelled("RECV dispatch, matching and reduction")

    # One-sided RDMA write or read through the transport
    def one_sided(self, handle, operation):
        raise NotModelled("PUT and GET through the transport")
