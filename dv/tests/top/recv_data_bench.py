"""Receive and reduce-on-receive data movement at the top level."""

import heapq
import os
import random

import cocotb
import numpy as np
from cocotb.triggers import RisingEdge
from cocotbext.axi import AxiStreamFrame

from mdo_clock import ClockCycles
from mdo_compile import ELEMENT_BYTES
from mdo_defs import D, error_name, status_name
from mdo_env import DATA_BASE, SQ_BASE, start, top_test, variant
from mdo_image import Buffer, ScheduleImage, Vertex
from mdo_ring import SQE_BYTES, load, run
from mdo_transport import EngineTransport, Fabric, PeerEndpoint, pauses, response_beats
from model.memory import SparseBytes
from model.protocol import Communicator, PeerRank, SendOp
from model.reduce import FLOAT_TYPE, LEGAL, Reducer

PEERS = (11, 12, 13, 14)
REMOTE = 0x9000_0000
OPERAND = DATA_BASE
RESULT = DATA_BASE + 0x0100_0000
PLAIN = DATA_BASE + 0x0200_0000
GUARD = 256
FORMAT_NAMES = {
    D.FMT_FP32: "FP32",
    D.FMT_BF16: "BF16",
    D.FMT_FP16: "FP16",
    D.FMT_E4M3: "E4M3",
    D.FMT_E5M2: "E5M2",
    D.FMT_INT32: "INT32",
    D.FMT_FP64: "FP64",
    D.FMT_INT64: "INT64",
}
OPERATOR_NAMES = {
    D.ROP_SUM: "SUM",
    D.ROP_PROD: "PROD",
    D.ROP_MIN: "MIN",
    D.ROP_MAX: "MAX",
    D.ROP_AND: "AND",
    D.ROP_OR: "OR",
    D.ROP_XOR: "XOR",
}

# Exponent width of each floating-point format
EXPONENT_BITS = {D.FMT_BF16: 8, D.FMT_FP16: 5, D.FMT_E4M3: 4, D.FMT_E5M2: 5, D.FMT_FP32: 8, D.FMT_FP64: 11}
UNSIGNED = {1: np.uint8, 2: np.uint16, 4: np.uint32, 8: np.uint64}


def expected_result(fmt, operand, received, op=D.ROP_SUM, saturate=False):
    """Result bytes from the reference model."""
    return Reducer(variant()).combine(fmt, op, saturate, operand, received)


# Operand generators


def float_values(rng, fmt, count):
    """Element bit patterns: normals near one, wide exponents, subnormals, near-overflow and raw bits."""
    size = ELEMENT_BYTES[fmt]
    width = 8 * size
    exponent_bits = EXPONENT_BITS[fmt]
    mantissa_bits = width - 1 - exponent_bits
    bias = (1 << (exponent_bits - 1)) - 1
    top = (1 << exponent_bits) - 1
    spread = min(12, bias)
    sign = rng.integers(0, 2, count, dtype=np.uint64)
    mantissa = rng.integers(0, 1 << mantissa_bits, count, dtype=np.uint64)
    exponent = rng.integers(bias - spread, bias + spread, count, dtype=np.uint64)
    kind = rng.integers(0, 16, count)
    exponent[kind == 0] = 0
    exponent[kind == 1] = rng.integers(1, top, int((kind == 1).sum()), dtype=np.uint64)
    exponent[kind == 2] = top - 1
    values = sign << np.uint64(width - 1) | exponent << np.uint64(mantissa_bits) | mantissa
    raw = rng.integers(0, (1 << width) - 1, count, dtype=np.uint64, endpoint=True)
    values[kind == 3] = raw[kind == 3]
    return values


def special_values(fmt):
    """Zeros, subnormals, the largest finite values, infinities and NaNs of a floating-point format."""
    width = 8 * ELEMENT_BYTES[fmt]
    exponent_bits = EXPONENT_BITS[fmt]
    mantissa_bits = width - 1 - exponent_bits
    bias = (1 << (exponent_bits - 1)) - 1
    sign = 1 << (width - 1)
    top = (1 << exponent_bits) - 1
    one = bias << mantissa_bits
    codes = np.arange(1 << min(width, 16), dtype=np.uint64) if width <= 16 else None
    if codes is not None:
        # Largest finite value and NaNs from the format's own definition (E4M3 has no infinity)
        with np.errstate(invalid="ignore"):
            floats = codes.astype(UNSIGNED[ELEMENT_BYTES[fmt]]).view(FLOAT_TYPE[fmt]).astype(np.float64)
        finite = codes[np.isfinite(floats) & (codes < sign)]
        largest = int(finite[-1])
        nan_codes = [int(c) for c in codes[np.isnan(floats)]]
        nans = [nan_codes[0], nan_codes[len(nan_codes) // 4], nan_codes[-1]]
        infinity = [int(c) for c in codes[np.isinf(floats)]]
    else:
        largest = ((top - 1) << mantissa_bits) | ((1 << mantissa_bits) - 1)
        nans = [top << mantissa_bits | 1 << (mantissa_bits - 1), top << mantissa_bits | 1, sign | top << mantissa_bits | 5]
        infinity = [top << mantissa_bits, sign | top << mantissa_bits]
    values = [0, sign, 1, sign | 1, (1 << mantissa_bits) - 1, 1 << mantissa_bits, one, sign | one, largest, sign | largest, largest - 1]
    return values + nans + infinity


def operands(rng, fmt, length):
    """Operand and received data; a fifth of the pairs nearly cancel, and every pair of special values leads."""
    count = length // ELEMENT_BYTES[fmt]
    dtype = UNSIGNED[ELEMENT_BYTES[fmt]]
    if fmt not in EXPONENT_BITS:
        data = rng.integers(0, 1 << 63, 2 * count, dtype=np.uint64)
        data[rng.random(2 * count) < 0.1] ^= np.uint64(0xFFFF_FFFF_FFFF_FFF0)
        return data[:count].astype(dtype).tobytes(), data[count:].astype(dtype).tobytes()
    width = 8 * ELEMENT_BYTES[fmt]
    a = float_values(rng, fmt, count)
    b = float_values(rng, fmt, count)
    near = rng.random(count) < 0.2
    b[near] = (a[near] ^ np.uint64(1 << (width - 1))) ^ rng.integers(0, 8, int(near.sum()), dtype=np.uint64)
    specials = special_values(fmt)
    pairs = [(x, y) for x in specials for y in specials][:count]
    for index, (x, y) in enumerate(pairs):
        a[index] = x
        b[index] = y
    return a.astype(dtype).tobytes(), b.astype(dtype).tobytes()


def element_mismatches(fmt, operand, received, want, seen, limit=4):
    size = ELEMENT_BYTES[fmt]
    bad = [i for i in range(0, len(want), size) if want[i : i + size] != seen[i : i + size]]
    lines = []
    for index in bad[:limit]:
        def word(data):
            return int.from_bytes(data[index : index + size], "little")

        lines.append(
            f"element {index // size}: operand {word(operand):#0{2 + 2 * size}x} received {word(received):#0{2 + 2 * size}x} "
            f"expected {word(want):#0{2 + 2 * size}x} seen {word(seen):#0{2 + 2 * size}x}"
        )
    return len(bad), lines


# Transport with back-to-back responses and a chosen answer order


class DataTransport(EngineTransport):
    """EngineTransport whose read responses queue back to back on s_axis_rxd.

    With hold set, due responses are held until that many are waiting or no
    new one has come for hold_cycles, and each batch goes out in the order
    given by order(work request). A completion follows the last beat of its
    response.
    """

    def __init__(self, *args, hold=0, hold_cycles=400, order=None, **kwargs):
        self.hold = hold
        self.hold_cycles = hold_cycles
        self.order = order
        self.held = []
        self.held_since = 0
        self.in_flight = {}
        self.batches = []
        super().__init__(*args, **kwargs)

    async def _respond(self):
        while True:
            await RisingEdge(self.clock)
            due = [item for item in self.responses if item[0] <= self.cycle]
            if due:
                for item in due:
                    self.responses.remove(item)
                heapq.heapify(self.responses)
                due.sort(key=lambda entry: (entry[0], entry[2]))
                self.held.extend(due)
                self.held_since = self.cycle
            if not self.held:
                continue
            if self.hold and len(self.held) < self.hold and self.cycle - self.held_since < self.hold_cycles:
                continue
            batch, self.held = self.held, []
            if self.order is not None:
                batch.sort(key=lambda entry: self.order(entry[3]))
            self.batches.append([entry[3] for entry in batch])
            for _, _, _, wr, status, with_data in batch:
                if not with_data:
                    self._schedule_completion(wr, self.cycle + self.rng.randint(*self.completion_gap), status)
                    continue
                data, _ = response_beats(self.fabric.memory(wr.peer).read(wr.remote_addr, wr.length), wr.length)
                self.rxd_source.send_nowait(AxiStreamFrame(data, tuser=[wr.tag] * len(data)))
                self.in_flight[wr.tag] = (wr, status)

    def _beat_taken(self, tag, last):
        super()._beat_taken(tag, last)
        if last and tag in self.in_flight:
            wr, status = self.in_flight.pop(tag)
            self._schedule_completion(wr, self.cycle + self.rng.randint(*self.completion_gap), status)


# Port activity per cycle: 0 idle, 1 valid without ready, 2 transfer


class PortMeter:
    def __init__(self, dut):
        self.dut = dut
        self.rxd = bytearray()
        self.write = bytearray()
        self.running = True
        cocotb.start_soon(self._run())

    @staticmethod
    def _state(valid, ready):
        return 2 if valid and ready else int(valid)

    async def _run(self):
        dut = self.dut
        while self.running:
            await RisingEdge(dut.clk)
            self.rxd.append(self._state(int(dut.s_axis_rxd_tvalid.value), int(dut.s_axis_rxd_tready.value)))
            self.write.append(self._state(int(dut.m_axi_wvalid.value), int(dut.m_axi_wready.value)))

    def window(self, trace, count=None):
        """(beats, cycles from first to last beat, idle cycles, stalled cycles) over the first `count` beats."""
        beats = [index for index in range(len(trace)) if trace[index] == 2][:count]
        if not beats:
            return 0, 0, 0, 0
        part = trace[beats[0] : beats[-1] + 1]
        return len(beats), len(part), part.count(0), part.count(1)


# Environment


async def setup(
    dut,
    ranks=1,
    read_latency=64,
    write_latency=32,
    busy=0.0,
    transport_latency=(16, 64),
    control_credits=64,
    bulk_credits=192,
    interleave=False,
    **transport_args,
):
    """Engine as rank 0 of communicator 0, with `ranks` emulated peers behind one transport."""
    env = await start(dut, read_latency=read_latency, write_latency=write_latency)
    env.mem.interleave = interleave
    fabric = Fabric(dut.clk, seed=3)
    streams = {"wr": env.wr_sink, "ctl": env.ctl_sink, "cpl": env.cpl_source, "ctl_in": env.ctl_source, "rxd": env.rxd_source}
    transport = DataTransport(dut, 0, fabric, env.mem, streams=streams, busy=busy, read_latency=transport_latency, **transport_args)
    members = [0] + list(PEERS[:ranks])
    peers = []
    for index in range(1, ranks + 1):
        rank = PeerRank(members[index], {0: Communicator(index, members)}, SparseBytes(), incarnation=5)
        peers.append(PeerEndpoint(rank, fabric, seed=index, busy=0.2))

    # Program communicator, rank map and credits
    await env.write_reg(D.REG_INCARNATION, 3)
    await env.set_comm(0, len(members), 0, 0)
    for index, peer in enumerate(members):
        await env.set_peer(index, peer)
    await env.write_reg(D.REG_CTL_CREDITS, control_credits)
    await env.write_reg(D.REG_BULK_CREDITS, bulk_credits)
    await env.write_reg(D.REG_CONTROL, 1 << D.CONTROL_ENABLE_BIT | 1 << D.CONTROL_CREDIT_LOAD_BIT)
    assert transport.load_credits(control_credits, bulk_credits), "transport refused the credit load"
    return env, transport, peers


def post_send(peer, tag, data, addr):
    """Post a send of `data` at the peer, destined for rank 0."""
    peer.rank.memory.write(addr, data)
    peer.rank.post_send(SendOp(0, 0, tag, len(data), addr))


def reduce_vertex(fmt, rank, tag, length, off_a=0, off_b=0, buf_a=0, buf_b=1, op=D.ROP_SUM, saturate=False):
    return Vertex(
        opcode=D.OPC_RECV_REDUCE,
        fmt=fmt,
        op=op,
        saturate=saturate,
        buf_a=buf_a,
        off_a=off_a,
        buf_b=buf_b,
        off_b=off_b,
        length=length,
        comm=0,
        rank=rank,
        tag=tag,
    )


def transport_state(env, transport):
    dut = env.dut
    outstanding = sorted(transport.ledger.outstanding.items())
    return (
        f"{len(outstanding)} work requests outstanding {[(tag, wr.opcode, wr.length) for tag, wr in outstanding[:8]]}, "
        f"{len(transport.in_flight)} responses on s_axis_rxd, {len(transport.held)} held, {len(transport.responses)} not due, "
        f"{len(transport.completions)} completions queued, rxd tvalid {dut.s_axis_rxd_tvalid.value} tready {dut.s_axis_rxd_tready.value}, "
        f"cpl tvalid {dut.s_axis_cpl_tvalid.value} tready {dut.s_axis_cpl_tready.value}, wr tvalid {dut.m_axis_wr_tvalid.value}, "
        f"fabric quiet {transport.fabric.quiet()}"
    )


async def run_schedule(env, handle, limit=200_000, transport=None):
    start_cycle = env.cycle
    try:
        cqe = await env.raw_command(run(handle, env.next_cookie()), limit=limit)
    except AssertionError:
        if transport is not None:
            env.log.error("RUN of handle %d stuck: %s", handle, transport_state(env, transport))
            status = await env.read_reg(D.REG_STATUS)
            env.log.error("STATUS %#x, reads %s", status, env.mem.read_log[-6:])
            answered = [(wr.peer, (wr.remote_addr - REMOTE) % 0x10_0000 // D.PIECE_BYTES) for batch in transport.batches for wr in batch]
            env.log.error("%d work requests issued, RDMA reads answered (peer, piece): %s", transport.ledger.issued, answered)
            env.log.error("writes %s", env.mem.write_log[-8:])
            env.log.error("abort counter %d, stale drops %d, unmatched drops %d", await env.read_counter(D.CNT_ABORTS), await env.read_counter(D.CNT_STALE_DROPS), await env.read_counter(D.CNT_UNMATCHED_DROPS))
        raise
    env.log.info("RUN of handle %d: %s %s after %d cycles", handle, status_name(cqe.status), error_name(cqe.error), env.cycle - start_cycle)
    return cqe


async def settle(env, transport, cycles=400):
    """Let the last messages and completions pass, then check the transport's rules."""
    for _ in range(cycles // 50):
        await ClockCycles(env.dut.clk, 50)
        if transport.idle() and transport.fabric.quiet():
            break
    for problem in transport.problems():
        env.soft(False, f"transport: {problem}")


def check_reduction(env, fmt, operand, received, result_addr, what, op=D.ROP_SUM, saturate=False):
    """Compare the result buffer with the model; return the expected bytes."""
    want = expected_result(fmt, operand, received, op, saturate)
    seen = env.mem.read(result_addr, len(want))
    if seen != want:
        count, lines = element_mismatches(fmt, operand, received, want, seen)
        env.soft(False, f"{what}: {count} of {len(want) // ELEMENT_BYTES[fmt]} {FORMAT_NAMES[fmt]} elements differ; " + "; ".join(lines))
    else:
        env.log.info("%s: %d %s elements bit-exact", what, len(want) // ELEMENT_BYTES[fmt], FORMAT_NAMES[fmt])
    return want


def check_unchanged(env, addr, data, what):
    seen = env.mem.read(addr, len(data))
    if seen != data:
        first = next(i for i in range(len(data)) if seen[i] != data[i])
        env.soft(False, f"{what} changed at byte {first} ({addr + first:#x})")


def guard_pattern(length):
    return bytes((0xA5 + 7 * i) & 0xFF for i in range(length))


async def single_reduce(dut, fmt, length, seed):
    """One RECV_REDUCE from rank 1, checked bit-exact."""
    env, transport, (peer,) = await setup(dut)
    rng = np.random.default_rng(seed)
    operand, received = operands(rng, fmt, length)
    env.write_host(OPERAND, operand)
    env.write_host(RESULT, guard_pattern(length + GUARD))
    post_send(peer, 7, received, REMOTE)
    image = ScheduleImage(buffers=[Buffer(OPERAND, length), Buffer(RESULT, length)], root=[0])
    image.add(reduce_vertex(fmt, 1, 7, length))
    handle = await env.load(image)
    cqe = await run_schedule(env, handle)
    env.soft(cqe.status == D.ST_OK, f"RUN completed {status_name(cqe.status)} {error_name(cqe.error)}")
    await settle(env, transport)
    check_reduction(env, fmt, operand, received, RESULT, f"{FORMAT_NAMES[fmt]} SUM of {length} bytes")
    check_unchanged(env, OPERAND, operand, "operand")
    check_unchanged(env, RESULT + length, guard_pattern(length + GUARD)[length:], "bytes past the result")
    env.soft(len(peer.rank.completed()) == 1, "peer send did not complete")
    env.finish(transport_idle=False)


# Reduce-on-receive


@top_test(cycles=120_000)
async def reduce_bf16_8k(dut):
    """RECV_REDUCE of 8 KB BF16 SUM on COE-A, bit-exact."""
    await single_reduce(dut, D.FMT_BF16, 8192, seed=1)


@top_test(cycles=120_000)
async def reduce_fp64_8k(dut):
    """RECV_REDUCE of 8 KB FP64 SUM on COE-H, bit-exact."""
    await single_reduce(dut, D.FMT_FP64, 8192, seed=4)


def sweep_cases(fmt):
    """(operator, saturate) of every receive in a format sweep; SATURATE toggles where it must be ignored."""
    cases = []
    for op in LEGAL[variant()][fmt]:
        if fmt in (D.FMT_E4M3, D.FMT_E5M2):
            cases += [(op, False), (op, True)]
        else:
            cases.append((op, len(cases) % 2 == 1))
    return cases


def outcome_counts(fmt, result):
    """Counts of NaN, infinite, subnormal and largest-magnitude elements in result bytes."""
    size = ELEMENT_BYTES[fmt]
    bits = np.frombuffer(result, UNSIGNED[size])
    with np.errstate(invalid="ignore"):
        values = bits.view(FLOAT_TYPE[fmt]).astype(np.float64)
    magnitude = np.abs(values[np.isfinite(values)])
    smallest_normal = 2.0 ** (2 - (1 << (EXPONENT_BITS[fmt] - 1)))
    return {
        "NaN": int(np.isnan(values).sum()),
        "infinite": int(np.isinf(values).sum()),
        "subnormal": int(((magnitude > 0) & (magnitude < smallest_normal)).sum()),
        "largest": int((magnitude == magnitude.max()).sum()) if len(magnitude) else 0,
    }


@top_test(cycles=200_000)
async def reduce_sweep(dut):
    """Every operator of one format (MDO_RECV_FORMAT) as concurrent RECV_REDUCEs, bit-exact against the model."""
    fmt = {name: code for code, name in FORMAT_NAMES.items()}[os.environ["MDO_RECV_FORMAT"]]
    assert fmt in LEGAL[variant()], f"{FORMAT_NAMES[fmt]} is not a format of this variant"
    cases = sweep_cases(fmt)
    length = 3072
    stride = 0x4000
    off_a, off_b = 0x300, 0x680
    env, transport, (peer,) = await setup(dut, busy=0.2, interleave=True)
    rng = np.random.default_rng(20 + fmt)
    image = ScheduleImage(buffers=[Buffer(OPERAND, stride * len(cases)), Buffer(RESULT, stride * len(cases))])
    data = []
    for index, (op, saturate) in enumerate(cases):
        operand, received = operands(rng, fmt, length)
        env.write_host(OPERAND + index * stride + off_a, operand)
        env.write_host(RESULT + index * stride, guard_pattern(stride))
        post_send(peer, 60 + index, received, REMOTE + index * stride + 0x80)
        image.add(
            reduce_vertex(fmt, 1, 60 + index, length, off_a=index * stride + off_a, off_b=index * stride + off_b, op=op, saturate=saturate)
        )
        data.append((op, saturate, operand, received))
    image.root = list(range(len(cases)))
    handle = await env.load(image)
    cqe = await run_schedule(env, handle, transport=transport)
    env.soft(cqe.status == D.ST_OK, f"RUN completed {status_name(cqe.status)} {error_name(cqe.error)}")
    await settle(env, transport)

    # Check every result and the bytes around it
    overflows = 0
    for index, (op, saturate, operand, received) in enumerate(data):
        what = f"{FORMAT_NAMES[fmt]} {OPERATOR_NAMES[op]} saturate {int(saturate)}"
        want = check_reduction(env, fmt, operand, received, RESULT + index * stride + off_b, what, op, saturate)
        if fmt in EXPONENT_BITS:
            env.log.info("%s: expected outcomes %s", what, outcome_counts(fmt, want))
        if fmt in (D.FMT_E4M3, D.FMT_E5M2) and op == D.ROP_SUM:
            other = expected_result(fmt, operand, received, op, not saturate)
            overflows += sum(1 for x, y in zip(want, other) if x != y)
        pattern = guard_pattern(stride)
        check_unchanged(env, RESULT + index * stride, pattern[:off_b], f"bytes before the {what} result")
        check_unchanged(env, RESULT + index * stride + off_b + length, pattern[off_b + length :], f"bytes past the {what} result")
        check_unchanged(env, OPERAND + index * stride + off_a, operand, f"{what} operand")
    if fmt in (D.FMT_E4M3, D.FMT_E5M2):
        env.log.info("%s: %d overflowing sums checked", FORMAT_NAMES[fmt], overflows)
        env.soft(overflows > 0, "no FP8 sum overflowed, so SATURATE went unchecked")
    env.soft(len(peer.rank.completed()) == len(cases), f"{len(peer.rank.completed())} of {len(cases)} peer sends completed")
    env.log.info("%d operand read beats interleaved with an open burst of another ID", env.mem.interleaved_beats)
    env.finish(transport_idle=False)


def piece_of(wr):
    return (wr.remote_addr - REMOTE) % 0x10_0000 // D.PIECE_BYTES


@top_test(cycles=150_000)
async def reduce_fp32_reverse_pieces(dut):
    """Two FP32 RECV_REDUCEs in flight, responses answered in reverse piece order."""
    length = 8192
    pieces = length // D.PIECE_BYTES
    env, transport, peers = await setup(dut, ranks=2, hold=2 * pieces, order=lambda wr: (-piece_of(wr), wr.peer))
    rng = np.random.default_rng(2)
    data = []
    for index, peer in enumerate(peers):
        operand, received = operands(rng, D.FMT_FP32, length)
        env.write_host(OPERAND + index * 0x10_0000, operand)
        env.write_host(RESULT + index * 0x10_0000, guard_pattern(length))
        post_send(peer, 20 + index, received, REMOTE + index * 0x10_0000)
        data.append((operand, received))
    buffers = []
    for index in range(2):
        buffers += [Buffer(OPERAND + index * 0x10_0000, length), Buffer(RESULT + index * 0x10_0000, length)]
    image = ScheduleImage(buffers=buffers, root=[0, 1])
    for index in range(2):
        image.add(reduce_vertex(D.FMT_FP32, index + 1, 20 + index, length, buf_a=2 * index, buf_b=2 * index + 1))
    handle = await env.load(image)
    cqe = await run_schedule(env, handle)
    env.soft(cqe.status == D.ST_OK, f"RUN completed {status_name(cqe.status)} {error_name(cqe.error)}")
    await settle(env, transport)

    # Check that responses really went out of piece order
    for batch in transport.batches:
        dut._log.info("answered batch: %s", [(wr.peer, piece_of(wr)) for wr in batch])
    reversed_pairs = 0
    for batch in transport.batches:
        for peer in {wr.peer for wr in batch}:
            order = [piece_of(wr) for wr in batch if wr.peer == peer]
            reversed_pairs += sum(1 for first, second in zip(order, order[1:]) if first > second)
    interleaved = any(len({wr.peer for wr in batch}) > 1 for batch in transport.batches)
    env.soft(reversed_pairs > 0 and interleaved, f"responses were not reversed across both receives ({len(transport.batches)} batches)")
    for index, (operand, received) in enumerate(data):
        check_reduction(env, D.FMT_FP32, operand, received, RESULT + index * 0x10_0000, f"receive {index}")
    env.finish(transport_idle=False)


@top_test(cycles=150_000)
async def reduce_fp32_unaligned_operand(dut):
    """FP32 RECV_REDUCE whose operand and result sit at different 2 KB phases."""
    length = 6016
    env, transport, (peer,) = await setup(dut, busy=0.3)
    rng = np.random.default_rng(5)
    operand, received = operands(rng, D.FMT_FP32, length)
    off_a, off_b = 0x300, 0x680
    env.write_host(OPERAND + off_a, operand)
    env.write_host(RESULT, guard_pattern(off_b + length + GUARD))
    post_send(peer, 30, received, REMOTE + 0x80)
    image = ScheduleImage(buffers=[Buffer(OPERAND, 0x4000), Buffer(RESULT, 0x4000)], root=[0])
    image.add(reduce_vertex(D.FMT_FP32, 1, 30, length, off_a=off_a, off_b=off_b))
    handle = await env.load(image)
    cqe = await run_schedule(env, handle)
    env.soft(cqe.status == D.ST_OK, f"RUN completed {status_name(cqe.status)} {error_name(cqe.error)}")
    await settle(env, transport)
    check_reduction(env, D.FMT_FP32, operand, received, RESULT + off_b, "unaligned FP32 SUM")
    pattern = guard_pattern(off_b + length + GUARD)
    check_unchanged(env, RESULT, pattern[:off_b], "bytes before the result")
    check_unchanged(env, RESULT + off_b + length, pattern[off_b + length :], "bytes past the result")
    env.finish(transport_idle=False)


# Plain receives


@top_test(cycles=300_000)
async def plain_receives_several_peers(dut):
    """RECVs from four peers with random gaps on s_axis_rxd and W back-pressure."""
    env, transport, peers = await setup(dut, ranks=4, busy=0.3, transport_latency=(8, 200))
    env.mem.write_if.w_channel.set_pause_generator(pauses(random.Random(8), 0.4))
    rng = np.random.default_rng(3)
    sizes = [(100, 128), (2048, 2048), (5000, 6144), (130, 4096), (9000, 9000), (2176, 2304)]
    image = ScheduleImage(buffers=[Buffer(PLAIN, 0x40_0000)])
    expected = []
    for rank, peer in enumerate(peers, 1):
        for index, (sent, posted) in enumerate(sizes):
            tag = 100 + index
            offset = (rank * len(sizes) + index) * 0x4000 + 128 * int(rng.integers(0, 24))
            payload = rng.integers(0, 256, sent, dtype=np.uint8).tobytes()
            remote = REMOTE + (rank << 20) + 128 * int(rng.integers(0, 16)) + index * 0x4000
            post_send(peer, tag, payload, remote)
            env.write_host(PLAIN + offset, guard_pattern(posted + GUARD))
            image.add(Vertex(opcode=D.OPC_RECV, buf_b=0, off_b=offset, length=posted, comm=0, rank=rank, tag=tag))
            expected.append((rank, tag, offset, payload, posted))
    image.root = list(range(len(image.vertices)))
    handle = await env.load(image)
    cqe = await run_schedule(env, handle, limit=250_000)
    env.soft(cqe.status == D.ST_OK, f"RUN completed {status_name(cqe.status)} {error_name(cqe.error)}")
    await settle(env, transport)

    # Check every destination and the bytes around it
    good = 0
    for rank, tag, offset, payload, posted in expected:
        seen = env.mem.read(PLAIN + offset, len(payload))
        if seen != payload:
            first = next(i for i in range(len(payload)) if seen[i] != payload[i])
            env.soft(False, f"receive from rank {rank} tag {tag}: byte {first} of {len(payload)} differs")
        else:
            good += 1
        tail = guard_pattern(posted + GUARD)[len(payload) :]
        check_unchanged(env, PLAIN + offset + len(payload), tail, f"bytes past the data of rank {rank} tag {tag}")
    sends = sum(len(peer.rank.completed()) for peer in peers)
    env.soft(sends == len(expected), f"{sends} of {len(expected)} peer sends completed")
    dut._log.info("%d of %d receives correct, %d work requests", good, len(expected), transport.ledger.issued)
    env.finish(transport_idle=False)


# Operand read error


async def post_raw(env, command):
    """Write one submission entry outside the model and ring the doorbell."""
    await env._sq_space()
    slot = env.sq_tail % (1 << env.sq_log2)
    env.mem.write(SQ_BASE + slot * SQE_BYTES, command.encode())
    env.sq_tail = (env.sq_tail + 1) % (1 << env.sq_log2)
    await env.doorbell()


async def wait_cookie(env, cookie, stash, limit):
    """Completion carrying `cookie`, or None after `limit` cycles; others go to stash."""
    if cookie in stash:
        return stash.pop(cookie)
    start_cycle = env.cycle
    while env.cycle - start_cycle < limit:
        try:
            cqe = await env.next_completion(limit - (env.cycle - start_cycle))
        except AssertionError:
            return None
        await env.write_reg(D.REG_CQ_HEAD, env.cq_head)
        env.log.info("%s", cqe)
        if cqe.cookie == cookie:
            return cqe
        stash[cqe.cookie] = cqe
    return None


@top_test(cycles=250_000)
async def reduce_operand_slverr(dut):
    """SLVERR on an operand read in mid-reduction aborts the run; another schedule then runs normally."""
    await reduction_error(dut, piece=9)


@top_test(cycles=250_000)
async def reduce_operand_slverr_first_piece(dut):
    """SLVERR on the operand read of the first piece, before any data has arrived."""
    await reduction_error(dut, piece=0)


@top_test(cycles=250_000)
async def reduce_operand_slverr_other(dut):
    """SLVERR on an operand read in mid-reduction of saturating E5M2 MAX (COE-A) or FP64 PROD (COE-H)."""
    if variant() == D.VARIANT_A:
        await reduction_error(dut, piece=5, fmt=D.FMT_E5M2, op=D.ROP_MAX, saturate=True)
    else:
        await reduction_error(dut, piece=5, fmt=D.FMT_FP64, op=D.ROP_PROD)


@top_test(cycles=250_000)
async def reduce_result_slverr(dut):
    """SLVERR on a result write in mid-reduction aborts the run with AXI_WRITE; another schedule then runs normally."""
    await reduction_error(dut, piece=9, side="result")


async def reduction_error(dut, piece, side="operand", fmt=None, op=D.ROP_SUM, saturate=False):
    """SLVERR on one beat of a 32 KB reduction, on the operand read or the result write of `piece`."""
    if fmt is None:
        fmt = D.FMT_FP32 if variant() == D.VARIANT_A else D.FMT_FP64
    expected_error = D.ERR_AXI_READ if side == "operand" else D.ERR_AXI_WRITE
    length = 32 * 1024
    env, transport, (peer,) = await setup(dut)
    rng = np.random.default_rng(6)
    operand, received = operands(rng, fmt, length)
    env.write_host(OPERAND, operand)
    post_send(peer, 40, received, REMOTE)
    bad = (OPERAND if side == "operand" else RESULT) + piece * D.PIECE_BYTES + 3 * 128
    if side == "operand":
        env.inject_read_error(bad, bad + 128)
    else:
        env.mem.inject_write_error(bad, bad + 128)
    image = ScheduleImage(buffers=[Buffer(OPERAND, length), Buffer(RESULT, length)], root=[0])
    image.add(reduce_vertex(fmt, 1, 40, length, op=op, saturate=saturate))
    failing = await env.load(image)
    aborts_before = await env.read_counter(D.CNT_ABORTS)

    # Run the schedule that meets the error
    stash = {}
    cookie = env.next_cookie()
    await post_raw(env, run(failing, cookie))
    cqe = await wait_cookie(env, cookie, stash, 40_000)
    if cqe is None:
        env.soft(False, f"RUN with an {side} SLVERR never completed (expected ABORTED {error_name(expected_error)})")
        env.log.error("state: %s", transport_state(env, transport))
        env.log.error("abort counter %d, writes %s", await env.read_counter(D.CNT_ABORTS), env.mem.write_log[-8:])
    else:
        env.soft(
            cqe.status == D.ST_ABORTED and cqe.error == expected_error,
            f"RUN with an {side} SLVERR completed {status_name(cqe.status)} {error_name(cqe.error)}, "
            f"expected ABORTED {error_name(expected_error)}",
        )
        aborts = await env.read_counter(D.CNT_ABORTS)
        env.soft(aborts == aborts_before + 1, f"abort counter moved from {aborts_before} to {aborts}")
    if side == "operand":
        env.soft(bool(env.mem.reads_in(bad, bad + 128)), "the faulty operand line was never read")
    else:
        written = [entry for entry in env.mem.write_log if entry[2] <= bad < entry[2] + entry[3] * 128]
        env.soft(bool(written), "the faulty result line was never written")

    # Load and run another schedule on fresh buffers
    small = 4096
    operand2, received2 = operands(rng, fmt, small)
    env.write_host(OPERAND + 0x10_0000, operand2)
    post_send(peer, 41, received2, REMOTE + 0x10_0000)
    image2 = ScheduleImage(buffers=[Buffer(OPERAND + 0x10_0000, small), Buffer(RESULT + 0x10_0000, small)], root=[0])
    image2.add(reduce_vertex(fmt, 1, 41, small, op=op, saturate=saturate))
    addr, image_bytes = env.place_image(image2)
    cookie2 = env.next_cookie()
    await post_raw(env, load(addr, image_bytes, cookie2))
    loaded = await wait_cookie(env, cookie2, stash, 20_000)
    env.soft(loaded is not None and loaded.status == D.ST_OK, f"LOAD of the second schedule: {loaded}")
    if loaded is not None and loaded.status == D.ST_OK:
        cookie3 = env.next_cookie()
        await post_raw(env, run(loaded.handle, cookie3))
        second = await wait_cookie(env, cookie3, stash, 40_000)
        env.soft(
            second is not None and second.status == D.ST_OK,
            f"RUN of another schedule after the SLVERR: {second if second is not None else 'no completion'}",
        )
        await settle(env, transport)
        check_reduction(env, fmt, operand2, received2, RESULT + 0x10_0000, "reduction after the SLVERR", op, saturate)
    if cqe is None:
        late = stash.get(cookie)
        env.soft(False, f"first RUN completion after the second run: {late}")
    env.finish(transport_idle=False)


# Throughput


async def send_after_post(env, peer, tag, data, addr, operand_low, operand_high, delay):
    """Post the send `delay` cycles after the engine's first read of the operand buffer."""
    while not env.mem.reads_in(operand_low, operand_high):
        await RisingEdge(env.dut.clk)
    first_read = env.mem.reads_in(operand_low, operand_high)[0][0]
    env.log.info("receive posted: first operand read at cycle %d; posting the send %d cycles later", first_read, delay)
    await ClockCycles(env.dut.clk, delay)
    post_send(peer, tag, data, addr)


def tready_low_runs(trace, first):
    """(length, offset from the first beat) of every run of offered beats with tready low, longest first."""
    runs = []
    position = first if first is not None else len(trace)
    while position < len(trace):
        if trace[position] == 1:
            end = position
            while end < len(trace) and trace[end] == 1:
                end += 1
            runs.append((end - position, position - first))
            position = end
        else:
            position += 1
    runs.sort(reverse=True)
    return runs


async def throughput(dut, fmt, transport_latency, seed, op=D.ROP_SUM, send_delay=None):
    """256 KiB RECV_REDUCE, 640-cycle memory latency, transport offering one beat per cycle.

    With send_delay set, the peer posts its send that many cycles after the
    receive is posted, so the receive's first pieces find their operands
    already prefetched.
    """
    length = 256 * 1024
    what = f"{FORMAT_NAMES[fmt]} {OPERATOR_NAMES[op]}"
    env, transport, (peer,) = await setup(dut, read_latency=640, write_latency=640, transport_latency=transport_latency)
    transport.set_busy(0)
    rng = np.random.default_rng(seed)
    operand, received = operands(rng, fmt, length)
    env.write_host(OPERAND, operand)
    if send_delay is None:
        post_send(peer, 50, received, REMOTE)
    image = ScheduleImage(buffers=[Buffer(OPERAND, length), Buffer(RESULT, length)], root=[0])
    image.add(reduce_vertex(fmt, 1, 50, length, op=op))
    handle = await env.load(image)
    if send_delay is not None:
        what += f", send {send_delay} cycles after the post"
        cocotb.start_soon(send_after_post(env, peer, 50, received, REMOTE, OPERAND, OPERAND + length, send_delay))
    meter = PortMeter(dut)
    cqe = await run_schedule(env, handle, limit=400_000, transport=transport)
    meter.running = False
    env.soft(cqe.status == D.ST_OK, f"RUN completed {status_name(cqe.status)} {error_name(cqe.error)}")
    await settle(env, transport)
    check_reduction(env, fmt, operand, received, RESULT, f"{what} of 256 KiB", op)

    # Measure both channels from the first accepted beat to the last beat of the segment
    beats, cycles, idle, stalled = meter.window(meter.rxd)
    # The completion entry write comes after the result, so only the result beats count
    w_beats, w_cycles, w_idle, w_stalled = meter.window(meter.write, length // D.BEAT_BYTES)
    rate = beats / cycles if cycles else 0.0
    w_rate = w_beats / w_cycles if w_cycles else 0.0

    # Report the wait for the first operand as a latency, apart from the rate
    offered = next((index for index, state in enumerate(meter.rxd) if state), None)
    first = meter.rxd.index(2) if 2 in meter.rxd else None
    first_wait = first - offered if first is not None and offered is not None else None

    # Find where the receive stream was held
    runs = tready_low_runs(meter.rxd, first)
    dut._log.info("longest tready-low runs after the first beat (cycles, at cycle): %s", runs[:6])
    dut._log.info(
        "s_axis_rxd: %d beats in %d cycles, %.3f beats per cycle (%d cycles with no beat offered, %d with tready low)",
        beats,
        cycles,
        rate,
        idle,
        stalled,
    )
    dut._log.info("s_axis_rxd: first beat accepted %s cycles after it was offered", first_wait)
    dut._log.info("m_axi W: %d beats in %d cycles, %.3f beats per cycle (%d idle, %d with wready low)", w_beats, w_cycles, w_rate, w_idle, w_stalled)
    print(
        f"THROUGHPUT {what} transport latency {transport_latency}: rxd {rate:.3f} W {w_rate:.3f} beats per cycle, "
        f"first beat waited {first_wait} cycles"
    )
    env.soft(beats == length // D.BEAT_BYTES, f"{beats} receive beats, expected {length // D.BEAT_BYTES}")
    env.soft(rate >= 0.9, f"s_axis_rxd rate {rate:.3f} beats per cycle, target 0.9")
    env.soft(w_rate >= 0.9, f"m_axi W rate {w_rate:.3f} beats per cycle, target 0.9")
    env.finish(transport_idle=False)


@top_test(cycles=400_000)
async def throughput_bf16_short(dut):
    await throughput(dut, D.FMT_BF16, (16, 32), seed=10)


@top_test(cycles=400_000)
async def throughput_bf16_long(dut):
    await throughput(dut, D.FMT_BF16, (640, 700), seed=11)


@top_test(cycles=400_000)
async def throughput_e4m3_short(dut):
    await throughput(dut, D.FMT_E4M3, (16, 32), seed=14)


@top_test(cycles=400_000)
async def throughput_e4m3_long(dut):
    await throughput(dut, D.FMT_E4M3, (640, 700), seed=15)


@top_test(cycles=400_000)
async def throughput_fp64_short(dut):
    await throughput(dut, D.FMT_FP64, (16, 32), seed=12)


@top_test(cycles=400_000)
async def throughput_fp64_long(dut):
    await throughput(dut, D.FMT_FP64, (640, 700), seed=13)


@top_test(cycles=400_000)
async def throughput_fp64_prod_short(dut):
    await throughput(dut, D.FMT_FP64, (16, 32), seed=16, op=D.ROP_PROD)


@top_test(cycles=400_000)
async def throughput_fp64_prod_long(dut):
    await throughput(dut, D.FMT_FP64, (640, 700), seed=17, op=D.ROP_PROD)


@top_test(cycles=400_000)
async def throughput_bf16_short_early(dut):
    await throughput(dut, D.FMT_BF16, (16, 32), seed=20, send_delay=1000)


@top_test(cycles=400_000)
async def throughput_bf16_long_early(dut):
    await throughput(dut, D.FMT_BF16, (640, 700), seed=21, send_delay=1000)


@top_test(cycles=400_000)
async def throughput_e4m3_short_early(dut):
    await throughput(dut, D.FMT_E4M3, (16, 32), seed=24, send_delay=1000)


@top_test(cycles=400_000)
async def throughput_e4m3_long_early(dut):
    await throughput(dut, D.FMT_E4M3, (640, 700), seed=25, send_delay=1000)


@top_test(cycles=400_000)
async def throughput_fp64_short_early(dut):
    await throughput(dut, D.FMT_FP64, (16, 32), seed=22, send_delay=1000)


@top_test(cycles=400_000)
async def throughput_fp64_long_early(dut):
    await throughput(dut, D.FMT_FP64, (640, 700), seed=23, send_delay=1000)


@top_test(cycles=400_000)
async def throughput_fp64_prod_short_early(dut):
    await throughput(dut, D.FMT_FP64, (16, 32), seed=26, op=D.ROP_PROD, send_delay=1000)


@top_test(cycles=400_000)
async def throughput_fp64_prod_long_early(dut):
    await throughput(dut, D.FMT_FP64, (640, 700), seed=27, op=D.ROP_PROD, send_delay=1000)


# Allreduce step


@top_test(cycles=400_000)
async def allreduce_step(dut):
    """Two schedules of four 64 KiB reduce receives each, one from every peer, run at once.

    Their operand reads and received data share the reorder buffer. The
    receive rate is measured and reported, and every result is checked.
    """
    fmt = D.FMT_BF16 if variant() == D.VARIANT_A else D.FMT_FP64
    length = 64 * 1024
    env, transport, peers = await setup(dut, ranks=4, read_latency=640, write_latency=640, transport_latency=(16, 32))
    transport.set_busy(0)
    for peer in peers:
        peer.busy = 0.0
    rng = np.random.default_rng(30)

    # Build one schedule per half, one receive per peer
    handles = []
    expected = []
    for half in range(2):
        image = ScheduleImage(buffers=[Buffer(OPERAND + half * 0x10_0000, 4 * length), Buffer(RESULT + half * 0x10_0000, 4 * length)], root=[0, 1, 2, 3])
        for index, peer in enumerate(peers):
            offset = index * length
            tag = 60 + 4 * half + index
            operand, received = operands(rng, fmt, length)
            env.write_host(OPERAND + half * 0x10_0000 + offset, operand)
            post_send(peer, tag, received, REMOTE + half * 0x10_0000 + offset)
            image.add(reduce_vertex(fmt, index + 1, tag, length, off_a=offset, off_b=offset))
            expected.append((operand, received, RESULT + half * 0x10_0000 + offset, f"schedule {half} receive from rank {index + 1}"))
        handles.append(await env.load(image))

    # Run both schedules at once
    meter = PortMeter(dut)
    stash = {}
    cookies = []
    for handle in handles:
        cookie = env.next_cookie()
        cookies.append(cookie)
        await post_raw(env, run(handle, cookie))
    for half, cookie in enumerate(cookies):
        cqe = await wait_cookie(env, cookie, stash, 200_000)
        env.soft(cqe is not None and cqe.status == D.ST_OK, f"RUN of schedule {half}: {cqe if cqe is not None else 'no completion'}")
    meter.running = False
    await settle(env, transport)
    for operand, received, result_addr, what in expected:
        check_reduction(env, fmt, operand, received, result_addr, what)

    beats, cycles, idle, stalled = meter.window(meter.rxd)
    rate = beats / cycles if cycles else 0.0
    first = meter.rxd.index(2) if 2 in meter.rxd else None
    dut._log.info("longest tready-low runs after the first beat (cycles, at cycle): %s", tready_low_runs(meter.rxd, first)[:6])
    print(
        f"THROUGHPUT allreduce step {FORMAT_NAMES[fmt]}, 8 receives of 64 KiB in two schedules: rxd {rate:.3f} beats per cycle "
        f"({beats} beats in {cycles} cycles, {idle} with no beat offered, {stalled} with tready low)"
    )
    env.soft(beats == 8 * length // D.BEAT_BYTES, f"{beats} receive beats, expected {8 * length // D.BEAT_BYTES}")
    env.finish(transport_idle=False)
