"""Submission and completion ring entries."""

from dataclasses import dataclass

from mdo_defs import D, error_name, status_name

SQE_BYTES = D.SQE_BITS // 8
CQE_BYTES = D.CQE_BITS // 8


@dataclass
class Command:
    opcode: int
    handle: int = 0
    cookie: int = 0
    image_addr: int = 0
    image_bytes: int = 0
    weight: int = 0
    limit: int = 0

    def encode(self):
        word = (
            (self.opcode & 0xFF) << D.SQE_OPCODE_LSB
            | (self.handle & 0xFFFF) << D.SQE_HANDLE_LSB
            | (self.cookie & 0xFFFFFFFF) << D.SQE_COOKIE_LSB
            | (self.image_addr & (1 << 64) - 1) << D.SQE_IMAGE_ADDR_LSB
            | (self.image_bytes & 0xFFFFFFFF) << D.SQE_IMAGE_BYTES_LSB
            | (self.weight & (1 << D.SQE_WEIGHT_W) - 1) << D.SQE_WEIGHT_LSB
            | (self.limit & (1 << D.SQE_LIMIT_W) - 1) << D.SQE_LIMIT_LSB
        )
        return word.to_bytes(SQE_BYTES, "little")


def load(image_addr, image_bytes, cookie, weight=0, limit=0):
    return Command(D.CMD_LOAD, 0, cookie, image_addr, image_bytes, weight, limit)


def run(handle, cookie):
    return Command(D.CMD_RUN, handle, cookie)


def unload(handle, cookie):
    return Command(D.CMD_UNLOAD, handle, cookie)


def abort(handle, cookie):
    return Command(D.CMD_ABORT, handle, cookie)


@dataclass
class Completion:
    opcode: int
    status: int
    handle: int
    phase: int
    cookie: int
    error: int
    detail: int
    sq_head: int
    slot: int = None

    @classmethod
    def decode(cls, raw, slot=None):
        word = int.from_bytes(raw[:CQE_BYTES], "little")
        return cls(
            opcode=word >> D.CQE_OPCODE_LSB & 0xFF,
            status=word >> D.CQE_STATUS_LSB & 0xFF,
            handle=word >> D.CQE_HANDLE_LSB & 0xFF,
            phase=word >> D.CQE_PHASE_BIT & 1,
            cookie=word >> D.CQE_COOKIE_LSB & 0xFFFFFFFF,
            error=word >> D.CQE_ERROR_LSB & 0xFF,
            detail=word >> D.CQE_DETAIL_LSB & 0xFFFFFFFF,
            sq_head=word >> D.CQE_SQ_HEAD_LSB & 0xFFFF,
            slot=slot,
        )

    def __str__(self):
        return (
            f"cqe[slot {self.slot}] op {self.opcode} {status_name(self.status)} handle {self.handle} "
            f"cookie {self.cookie:#x} error {error_name(self.error)} detail {self.detail} phase {self.phase}"
        )
