"""Top-level tests of graph execution through the rings."""

import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge
from cocotbext.axi import AxiResp

from mdo_clock import ClockCycles
from mdo_compile import copy_chain, nop_chain, nop_tree, random_dag
from mdo_compile import binomial_broadcast, recursive_doubling_allreduce, ring_allreduce, sparse_neighbor_exchange
from mdo_defs import D, error_name
from mdo_env import CQ_BASE, DATA_BASE, TopEnv, first_cycle_read, scale, start, top_test, variant
from mdo_image import Buffer, ScheduleImage, Vertex
from mdo_ring import Command, abort, load, run, unload
from model.engine import REGISTERS

UNMAPPED = (0x0018, 0x003C, 0x0120, 0x01FC, 0x020C, 0x7FFC, 0xFFFC)


# Helpers


def rng(name):
    return random.Random(f"{name}-{variant()}")


def cycle_graph():
    """Root -> 0 -> 1 -> 2 -> 1: vertices 1 and 2 never reach zero."""
    image = ScheduleImage(vertices=[Vertex(), Vertex(), Vertex()], root=[0])
    image.vertices[0].succ = [1]
    image.vertices[1].succ = [2]
    image.vertices[2].succ = [1]
    return image


def fill(rand, length):
    return bytes(rand.getrandbits(8) for _ in range(length))


async def expect_bytes(env, addr, length, what):
    want = env.model.memory.read(addr, length)
    seen = env.mem.read(addr, length)
    if seen != want:
        first = next(i for i in range(length) if seen[i] != want[i])
        raise AssertionError(f"{what}: byte {first} at {addr + first:#x} is {seen[first]:#04x}, model {want[first]:#04x}")


async def check_counters(env, indices=(D.CNT_COMMANDS, D.CNT_COMPLETIONS, D.CNT_RUNS_FINISHED, D.CNT_ABORTS)):
    # Let the last completion write get its response, which is when CQ_TAIL moves
    for _ in range(100):
        if await env.read_reg(D.REG_CQ_TAIL) == env.cq_head:
            break
        await ClockCycles(env.dut.clk, 16)
    else:
        raise AssertionError(f"CQ_TAIL never reached {env.cq_head}")
    for index in indices:
        seen = await env.read_counter(index)
        want = env.model.counter(index)
        assert seen == want, f"counter {index} is {seen}, model {want}"


async def watch_quiet(env, until):
    """Fail if the engine issues a transfer before `until` is set."""
    dut = env.dut
    names = ("m_axi_arvalid", "m_axi_awvalid", "m_axi_wvalid", "m_axis_wr_tvalid", "m_axis_ctl_tvalid")
    await RisingEdge(dut.clk)
    while not until():
        await RisingEdge(dut.clk)
        await ReadOnly()
        for name in names:
            value = getattr(dut, name).value
            if value.is_resolvable and int(value):
                raise AssertionError(f"{name} high before STATUS.READY")


INPUT_HANDSHAKES = (
    ("s_axil_awvalid", "s_axil_awready"),
    ("s_axil_wvalid", "s_axil_wready"),
    ("s_axil_arvalid", "s_axil_arready"),
    ("s_axis_cpl_tvalid", "s_axis_cpl_tready"),
    ("s_axis_ctl_tvalid", "s_axis_ctl_tready"),
    ("s_axis_rxd_tvalid", "s_axis_rxd_tready"),
)


async def offer_in_reset(env, cycles):
    """Hold every input valid high in reset and record any handshake."""
    dut = env.dut
    seen = set()
    for valid, _ in INPUT_HANDSHAKES:
        getattr(dut, valid).value = 1
    for _ in range(cycles):
        await RisingEdge(dut.clk)
        await ReadOnly()
        for valid, ready in INPUT_HANDSHAKES:
            value = getattr(dut, ready).value
            if value.is_resolvable and int(value) and ready not in seen:
                seen.add(ready)
                env.soft(False, f"{ready} accepted a transfer while rst_n is low")
    await RisingEdge(dut.clk)
    for valid, _ in INPUT_HANDSHAKES:
        getattr(dut, valid).value = 0


# Registers and reset


@top_test(cycles=60_000)
async def register_reset_values(dut):
    """Reset values, STATUS.READY after the clear, read-back and unmapped addresses."""
    env = TopEnv(dut)
    ready = {"seen": False}
    cocotb.start_soon(watch_quiet(env, lambda: ready["seen"]))
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 2)
    await offer_in_reset(env, 8)

    # Access in the first cycle after reset ends
    identity = await first_cycle_read(env, D.REG_ID)
    env.model.reset()
    env.soft(identity is not None, "ID read held from the first cycle after reset got no response")
    env.soft(identity in (None, D.ID_VALUE), f"ID read in the first cycle after reset is {identity}")
    cycles = await env.wait_ready()
    ready["seen"] = True

    # Check reset values
    dut._log.info("checking reset values")
    for addr in REGISTERS:
        want = env.model.reset_value(addr)
        if addr == D.REG_STATUS:
            want = env.model.regs[D.REG_STATUS]
        if want is None:
            continue
        seen = await env.read_reg(addr)
        env.soft(seen == want, f"register {addr:#05x} resets to {seen:#x}, expected {want:#x}")

    # Check read-back of every RW register
    dut._log.info("checking read-back")
    patterns = (0xFFFFFFFF, 0xA5A5A5A5, 0x5A5A5A5A, 0)
    for addr, (_, mask) in REGISTERS.items():
        if mask is None or addr in (D.REG_CONTROL, D.REG_SQ_TAIL, D.REG_COUNTER_SELECT):
            continue
        for pattern in patterns:
            await env.write_reg(addr, pattern)
            seen = await env.read_reg(addr)
            want = env.model.readback(addr, pattern)
            env.soft(seen == want, f"register {addr:#05x} wrote {pattern:#x} read {seen:#x}, expected {want:#x}")

    # Check the indirect tables through their read commands
    dut._log.info("checking communicator table and rank map")
    await env.set_comm(5, 7, 3, 0x1234)
    await env.set_comm(6, 2, 1, 0x10, valid=False)
    await env.set_peer(0x3FFF, 0xBEEF)
    await env.set_peer(17, 0x0042)
    for index in (5, 6, 9):
        await env.write_reg(D.REG_COMM_INDEX, index)
        await env.write_reg(D.REG_COMM_CMD, D.TABLE_CMD_READ)
        await env._table_idle(D.REG_COMM_CMD)
        for addr in (D.REG_COMM_SIZE_RANK, D.REG_COMM_BASE):
            want, care = env.model.table_data(addr)
            seen = await env.read_reg(addr)
            env.soft(seen & care == want & care, f"communicator {index} register {addr:#05x} reads {seen:#x}, expected {want:#x}")
    for index in (0x3FFF, 17):
        await env.write_reg(D.REG_RANKMAP_INDEX, index)
        await env.write_reg(D.REG_RANKMAP_CMD, D.TABLE_CMD_READ)
        await env._table_idle(D.REG_RANKMAP_CMD)
        want, care = env.model.table_data(D.REG_RANKMAP_PEER)
        seen = await env.read_reg(D.REG_RANKMAP_PEER)
        env.soft(seen & care == want & care, f"rank map {index} reads {seen:#x}, expected {want:#x}")

    # Check unmapped addresses
    for addr in UNMAPPED:
        response = await env.axil.write(addr, b"\xff\xff\xff\xff")
        env.soft(response.resp == AxiResp.OKAY, f"unmapped write {addr:#x} answered {response.resp}")
        response = await env.axil.read(addr, 4)
        env.soft(response.resp == AxiResp.OKAY, f"unmapped {addr:#x} answered {response.resp}")
        env.soft(int.from_bytes(response.data, "little") == 0, f"unmapped {addr:#x} reads non-zero")
    env.finish()


@top_test(cycles=20_000)
async def register_write_behind_response(dut):
    """Two IRQ_DATA writes back to back with BREADY low: the second is taken in the cycle after the first response."""
    env = await start(dut, rings=False)
    responses = env.axil.write_if.b_channel
    hold = 4

    # Hold BREADY low and queue both writes
    responses.pause = True
    await ClockCycles(dut.clk, 2)
    await ReadOnly()
    assert not int(dut.s_axil_bready.value), "BREADY still high with the response channel paused"
    await RisingEdge(dut.clk)
    first, second = 0x1357_9BDF, 0x2468_ACE0
    writes = [cocotb.start_soon(env.write_reg(D.REG_IRQ_DATA, value)) for value in (first, second)]

    # Watch every cycle until well after the second response
    taken = {"aw": [], "w": []}
    handshakes = []
    pending = []
    waited = 0
    start_cycle = env.cycle
    while len(handshakes) < 2 or env.cycle < handshakes[-1] + 16:
        await RisingEdge(dut.clk)
        if waited == hold:
            responses.pause = False
        await ReadOnly()
        cycle = env.cycle
        if cycle - start_cycle > 200:
            raise AssertionError(f"no second write response 200 cycles after the writes: AW {taken['aw']}, W {taken['w']}, B {handshakes}")
        bvalid = int(dut.s_axil_bvalid.value)
        bready = int(dut.s_axil_bready.value)
        for channel in ("aw", "w"):
            ready = int(getattr(dut, f"s_axil_{channel}ready").value)
            if ready and len(taken[channel]) > len(handshakes):
                pending.append((cycle, channel.upper()))
            if ready and int(getattr(dut, f"s_axil_{channel}valid").value):
                taken[channel].append(cycle)
        if bvalid and bready:
            handshakes.append(cycle)
        elif bvalid:
            waited += 1
    for write in writes:
        await write
    dut._log.info("AW taken in cycles %s, W in %s, B in %s", taken["aw"], taken["w"], handshakes)

    # Check the transfers against the first response
    env.soft(not pending, f"ready high with a write response pending, in (cycle, channel) {pending[:4]}")
    env.soft(len(taken["aw"]) == 2 and len(taken["w"]) == 2, f"AW taken in cycles {taken['aw']}, W in {taken['w']}, expected two each")
    env.soft(len(handshakes) == 2, f"B taken in cycles {handshakes}, expected two responses")
    env.soft(waited >= hold, f"the first response waited {waited} cycles for BREADY, expected {hold}")
    if len(taken["aw"]) == 2 and len(taken["w"]) == 2 and len(handshakes) == 2:
        env.soft(taken["aw"][0] == taken["w"][0], f"first AW taken in cycle {taken['aw'][0]} and W in {taken['w'][0]}, expected together")
        for channel in ("aw", "w"):
            env.soft(
                taken[channel][1] == handshakes[0] + 1,
                f"second {channel.upper()} taken in cycle {taken[channel][1]}, expected {handshakes[0] + 1}, the cycle after the first response",
            )
        env.soft(handshakes[1] > max(taken["aw"][1], taken["w"][1]), f"second response in cycle {handshakes[1]} before the second write was taken")
    value = await env.read_reg(D.REG_IRQ_DATA)
    env.soft(value == second, f"IRQ_DATA reads {value:#x} after both writes, expected {second:#x}")
    env.finish()


@top_test(cycles=200_000)
async def reset_in_mid_traffic(dut):
    """Reset during a run of copies, then an access in the first cycle and a clean rerun."""
    env = await start(dut, read_latency=100)
    rand = rng("reset")
    source = Buffer(DATA_BASE, 64 * 1024)
    dest = Buffer(DATA_BASE + 0x10_0000, 64 * 1024)
    env.write_host(source.addr, fill(rand, source.size))
    image = copy_chain([(source, 4096 * i, dest, 4096 * i, 4096) for i in range(16)])
    handle = await env.load(image)
    await env.submit(run(handle, env.next_cookie()))

    # Wait for the copies to be under way
    writes = len(env.mem.write_log)
    for _ in range(20_000):
        await RisingEdge(dut.clk)
        if len(env.mem.write_log) > writes + 4:
            break
    else:
        raise AssertionError("no copy traffic seen after RUN")
    dut._log.info("asserting reset in mid-run at cycle %d", env.cycle)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 4)
    identity = await first_cycle_read(env, D.REG_ID)
    env.soft(identity is not None, "ID read held from the first cycle after reset got no response")
    env.soft(identity in (None, D.ID_VALUE), f"ID read in the first cycle after reset is {identity}")
    env.model.reset()
    env.model.memory.write(source.addr, env.mem.read(source.addr, source.size))
    await env.wait_ready()
    for addr in (D.REG_SQ_HEAD, D.REG_CQ_TAIL, D.REG_CONTROL, D.REG_SQ_BASE_LO, D.REG_STATUS):
        want = env.model.regs[addr]
        seen = await env.read_reg(addr)
        assert seen == want, f"register {addr:#05x} after reset is {seen:#x}, expected {want:#x}"

    # Run the same schedule from a clean state
    env.write_host(dest.addr, bytes(dest.size))
    await env.setup_rings()
    handle = await env.load(image)
    assert handle == 0, f"first load after reset got handle {handle}"
    cqe = await env.run(handle)
    assert cqe.status == D.ST_OK
    await expect_bytes(env, dest.addr, dest.size, "copy after reset")
    await check_counters(env)
    env.finish()


# Load, run, rerun, unload


@top_test(cycles=400_000)
async def load_run_rerun_unload(dut):
    """Copies run, rerun without a refetch of the image, then unload."""
    env = await start(dut)
    rand = rng("rerun")
    source = Buffer(DATA_BASE, 16 * 1024)
    middle = Buffer(DATA_BASE + 0x1_0000, 16 * 1024)
    dest = Buffer(DATA_BASE + 0x2_0000, 16 * 1024)
    scratch = Buffer(0, 4096, scratch=True)
    env.write_host(source.addr, fill(rand, source.size))
    pairs = [
        (source, 0, middle, 2048, 5000),
        (middle, 2048, dest, 128, 5000),
        (source, 8192, scratch, 0, 4096),
        (scratch, 0, dest, 8192, 4096),
        (source, 128, dest, 12288, 1),
    ]
    image = copy_chain(pairs, scratch_bytes=4096)
    image_addr = env.image_next
    handle = await env.load(image)
    assert handle == 0, f"first load got handle {handle}"
    image_range = (image_addr, image_addr + image.length())

    for attempt in range(3):
        marker = len(env.mem.read_log)
        cqe = await env.run(handle)
        assert cqe.status == D.ST_OK
        await expect_bytes(env, middle.addr, middle.size, f"run {attempt} middle")
        await expect_bytes(env, dest.addr, dest.size, f"run {attempt} dest")
        if attempt:
            refetch = env.mem.reads_in(*image_range, since=marker)
            assert not refetch, f"rerun {attempt} read the image again: {refetch[:4]}"
        env.write_host(source.addr, fill(rand, source.size))

    # Unload frees the handle
    (_, (cqe,)) = await env.command(unload(handle, env.next_cookie()))
    assert cqe.status == D.ST_OK
    await env.command(run(handle, env.next_cookie()), unload(handle, env.next_cookie()))
    again = await env.load(image)
    assert again == 0, f"load after unload got handle {again}"
    await check_counters(env)
    env.finish()


@top_test(cycles=600_000)
async def rerun_epoch_wrap(dut):
    """More than 255 runs of one schedule, through the epoch rewrite."""
    env = await start(dut, read_latency=16, write_latency=8)
    runs = 260
    image = random_dag(40, 120, rng("wrap"))
    image_addr = env.image_next
    handle = await env.load(image)
    marker = len(env.mem.read_log)
    for batch in range(0, runs, 16):
        count = min(16, runs - batch)
        # Runs of one handle are serial: the next RUN goes in after the completion
        for _ in range(count):
            cqe = await env.run(handle)
            assert cqe.status == D.ST_OK
        dut._log.info("%d runs finished", batch + count)
    refetch = env.mem.reads_in(image_addr, image_addr + image.length(), since=marker)
    assert not refetch, f"a rerun read the image again: {refetch[:4]}"
    await check_counters(env)
    env.finish()


@top_test(cycles=400_000)
async def copy_dag_latency(dut):
    """Parallel and dependent copies under 640-cycle memory latency with reordered reads."""
    env = await start(dut, read_latency=640, write_latency=100)
    env.mem.reorder = True
    rand = rng("copydag")
    source = Buffer(DATA_BASE, 32 * 1024)
    stage = Buffer(DATA_BASE + 0x1_0000, 32 * 1024)
    dest = Buffer(DATA_BASE + 0x2_0000, 32 * 1024)
    env.write_host(source.addr, fill(rand, source.size))
    image = ScheduleImage(buffers=[source, stage, dest])

    # Eight independent copies, each followed by a dependent one, joined by a NOP
    join = Vertex()
    firsts = []
    for index in range(8):
        length = rand.choice((128, 1000, 2048, 3000, 4096))
        first = image.add(Vertex(opcode=D.OPC_COPY, buf_a=0, off_a=4096 * index, buf_b=1, off_b=4096 * index, length=length))
        second = image.add(Vertex(opcode=D.OPC_COPY, buf_a=1, off_a=4096 * index, buf_b=2, off_b=4096 * index, length=length))
        image.vertices[first].succ = [second]
        firsts.append((first, second))
    end = image.add(join)
    for _, second in firsts:
        image.vertices[second].succ = [end]
    image.root = [first for first, _ in firsts]
    handle = await env.load(image)
    cqe = await env.run(handle)
    assert cqe.status == D.ST_OK
    await expect_bytes(env, stage.addr, stage.size, "stage")
    await expect_bytes(env, dest.addr, dest.size, "dest")
    env.finish()


# Handle states


@top_test(cycles=200_000)
async def handle_states(dut):
    """BUSY, BAD_HANDLE, BAD_COMMAND and host abort of a run that cannot finish."""
    env = await start(dut)
    stuck = await env.load(cycle_graph())
    idle = await env.load(nop_tree(31))
    (run_expect,) = await env.submit(run(stuck, env.next_cookie()))
    assert run_expect.pending and env.model.handle_state(stuck) == "stalled"

    # Commands against a running handle and a free one
    await env.command(
        run(stuck, env.next_cookie()),
        unload(stuck, env.next_cookie()),
        run(9, env.next_cookie()),
        run(D.SCHED_COUNT + 6, env.next_cookie()),
        run(300, env.next_cookie()),
        unload(9, env.next_cookie()),
        abort(9, env.next_cookie()),
        abort(idle, env.next_cookie()),
        Command(0, 0, env.next_cookie()),
        Command(9, idle, env.next_cookie()),
        Command(0xFF, idle, env.next_cookie()),
    )

    # The idle handle still runs while the other is stuck
    cqe = await env.run(idle)
    assert cqe.status == D.ST_OK

    # Host abort: the ABORT completes at once and the RUN completes ABORTED
    await env.submit(abort(stuck, env.next_cookie()))
    seen = await env.collect(2)
    assert {cqe.opcode for cqe in seen} == {D.CMD_ABORT, D.CMD_RUN}

    # The aborted schedule stays loaded; unload both
    await env.command(unload(stuck, env.next_cookie()), unload(idle, env.next_cookie()))
    await env.command(run(stuck, env.next_cookie()))
    await check_counters(env)
    env.finish()


@top_test(cycles=200_000)
async def run_timeout(dut):
    """A run that cannot finish is aborted by RUN_TIMEOUT."""
    env = await start(dut)
    await env.write_reg(D.REG_RUN_TIMEOUT, 3000)
    stuck = await env.load(cycle_graph())
    await env.submit(run(stuck, env.next_cookie()))
    (cqe,) = await env.collect(1, limit=50_000)
    assert cqe.status == D.ST_ABORTED and cqe.error == D.ERR_RUN_TIMEOUT
    await env.write_reg(D.REG_RUN_TIMEOUT, 0)
    ok = await env.load(nop_chain(10))
    assert (await env.run(ok)).status == D.ST_OK
    await check_counters(env)
    env.finish()


# Loader checks


def _base(count=6):
    image = ScheduleImage(vertices=[Vertex() for _ in range(count)], root=[0])
    for index in range(count - 1):
        image.vertices[index].succ = [index + 1]
    return image


def _copies():
    buffers = [Buffer(DATA_BASE, 8192), Buffer(DATA_BASE + 0x1_0000, 8192)]
    image = ScheduleImage(buffers=buffers, root=[0])
    for index in range(4):
        image.add(Vertex(opcode=D.OPC_COPY, buf_a=0, buf_b=1, off_a=128 * index, off_b=128 * index, length=256))
    for index in range(3):
        image.vertices[index].succ = [index + 1]
    return image


def _remote(vertex, extra_buffers=()):
    """Chain with one remote operation at vertex 2 on communicator 1."""
    image = _base(5)
    image.buffers = [Buffer(DATA_BASE, 8192), Buffer(DATA_BASE + 0x1_0000, 8192, remote=True)] + list(extra_buffers)
    succ = image.vertices[2].succ
    vertex.succ = succ
    image.vertices[2] = vertex
    return image


def _edit(image, action):
    action(image)
    return image


def _set(obj, **fields):
    for name, value in fields.items():
        setattr(obj, name, value)
    return obj


def _header(image, **fields):
    image.header.update(fields)
    return image


def _span_overlap():
    """Edge array [C, A, B]; the root span covers A and B, and both A and B own span [0, 1)."""
    image = ScheduleImage(vertices=[Vertex(), Vertex(), Vertex()])
    image.edge_array = [2, 0, 1]
    image.root = [0, 1]
    image.header.update(root_start=1, root_count=2, edge_count=3)
    for index in (0, 1):
        image.vertices[index].succ_start = 0
        image.vertices[index].succ_count = 1
    image.vertices[2].succ_start = 1
    image.vertices[2].succ_count = 0
    return image


def _span_overlap_tiled_root():
    """Same graph with ROOT_START 0: A's span restarts at edge 0."""
    image = ScheduleImage(vertices=[Vertex(), Vertex(), Vertex()])
    image.edge_array = [0, 1, 2]
    image.root = [0, 1]
    image.header.update(root_count=2, edge_count=3)
    image.vertices[0].succ_start = 0
    image.vertices[0].succ_count = 1
    image.vertices[1].succ_start = 0
    image.vertices[1].succ_count = 1
    image.vertices[2].succ_start = 3
    image.vertices[2].succ_count = 0
    return image


def _uncovered_edge():
    """An edge entry past the last span that no span covers."""
    image = _base(4)
    image.edge_array = image.edges() + [3]
    return image


def _unreached():
    image = _base(5)
    image.vertices[3].succ = []
    image.vertices[2].succ = [4]
    return image


def _big(vertex_count, edge_count):
    """NOP graph with the root span holding every edge."""
    image = ScheduleImage(vertices=[Vertex() for _ in range(vertex_count)])
    image.root = [index % vertex_count for index in range(edge_count)]
    return image


def loader_cases():
    """(name, intended error, image builder, load address offset, length delta)."""
    h = variant() == D.VARIANT_H
    wrong_format = D.FMT_BF16 if h else D.FMT_FP64
    wrong_operator = (D.ROP_AND, D.FMT_FP32) if h else (D.ROP_PROD, D.FMT_FP32)
    reduce_format = D.FMT_FP64 if h else D.FMT_BF16

    def reduce(**fields):
        vertex = Vertex(opcode=D.OPC_RECV_REDUCE, comm=1, rank=1, fmt=reduce_format, op=D.ROP_SUM, buf_a=0, buf_b=0, length=1024)
        return _set(vertex, **fields)

    def send(**fields):
        return _set(Vertex(opcode=D.OPC_SEND, comm=1, rank=1, buf_a=0, length=1024), **fields)

    return [
        ("bad magic", D.ERR_BAD_MAGIC, lambda: _header(_base(), magic=0x12345678), 0, 0),
        ("bad version", D.ERR_BAD_VERSION, lambda: _header(_base(), version=2), 0, 0),
        ("image bytes differ from LOAD", D.ERR_BAD_LAYOUT, _base, 0, 128),
        ("image address unaligned", D.ERR_BAD_LAYOUT, _base, 64, 0),
        ("image shorter than a header", D.ERR_BAD_LAYOUT, lambda: _header(_base(), image_bytes=64), 0, 0),
        ("vertex offset unaligned", D.ERR_BAD_LAYOUT, lambda: _header(_base(), vertex_offset=192), 0, 0),
        ("vertex offset inside buffer table", D.ERR_BAD_LAYOUT, lambda: _header(_copies(), vertex_offset=128), 0, 0),
        ("edge offset inside vertex array", D.ERR_BAD_LAYOUT, lambda: _header(_base(8), edge_offset=256), 0, 0),
        ("edge array past image end", D.ERR_BAD_LAYOUT, lambda: _header(_base(), image_bytes=_base().length() - 4), 0, 0),
        ("no vertex", D.ERR_VERTEX_LIMIT, lambda: _header(ScheduleImage(), edge_count=0), 0, 0),
        ("too many vertices", D.ERR_VERTEX_LIMIT, lambda: _big(D.VERTEX_LIMIT + 1, D.VERTEX_LIMIT + 1), 0, 0),
        ("too many edges", D.ERR_EDGE_LIMIT, lambda: _big(1, D.EDGE_LIMIT + 1), 0, 0),
        ("too many buffers", D.ERR_BAD_BUFFER, lambda: _set(_base(), buffers=[Buffer(DATA_BASE, 128)] * 17), 0, 0),
        ("scratch over slice", D.ERR_NO_SCRATCH, lambda: _set(_base(), scratch_bytes=0x10080), 0, 0),
        ("scratch not whole beats", D.ERR_NO_SCRATCH, lambda: _set(_base(), scratch_bytes=200), 0, 0),
        (
            "scratch buffer past scratch bytes",
            D.ERR_NO_SCRATCH,
            lambda: _set(_copies(), scratch_bytes=1024, buffers=[Buffer(DATA_BASE, 8192), Buffer(0, 8192), Buffer(512, 640, scratch=True)]),
            0,
            0,
        ),
        (
            "scratch and remote buffer",
            D.ERR_BAD_BUFFER,
            lambda: _set(_copies(), buffers=[Buffer(DATA_BASE, 8192), Buffer(DATA_BASE, 8192), Buffer(0, 128, scratch=True, remote=True)]),
            0,
            0,
        ),
        ("opcode past COPY", D.ERR_BAD_OPCODE, lambda: _edit(_base(), lambda i: _set(i.vertices[3], opcode=7)), 0, 0),
        ("opcode 15", D.ERR_BAD_OPCODE, lambda: _edit(_base(), lambda i: _set(i.vertices[0], opcode=15)), 0, 0),
        ("ANY_TAG on a NOP", D.ERR_BAD_OPCODE, lambda: _edit(_base(), lambda i: _set(i.vertices[4], any_tag=True)), 0, 0),
        ("ANY_SOURCE on a SEND", D.ERR_BAD_OPCODE, lambda: _remote(send(any_source=True)), 0, 0),
        ("communicator not valid", D.ERR_BAD_COMM, lambda: _remote(send(comm=2)), 0, 0),
        ("rank past size", D.ERR_BAD_RANK, lambda: _remote(send(rank=4)), 0, 0),
        ("rank is local rank", D.ERR_BAD_RANK, lambda: _remote(send(rank=0)), 0, 0),
        ("rank map overflow", D.ERR_BAD_RANK, lambda: _remote(send(comm=3, rank=3)), 0, 0),
        ("reduce format", D.ERR_BAD_FORMAT, lambda: _remote(reduce(fmt=wrong_format)), 0, 0),
        ("reduce operator", D.ERR_BAD_OPERATOR, lambda: _remote(reduce(op=wrong_operator[0], fmt=wrong_operator[1])), 0, 0),
        ("reduce operator XOR on float", D.ERR_BAD_OPERATOR, lambda: _remote(reduce(op=D.ROP_XOR, fmt=D.FMT_FP32)), 0, 0),
        ("reduce length not whole elements", D.ERR_BAD_LENGTH, lambda: _remote(reduce(fmt=D.FMT_FP32, length=1022)), 0, 0),
        ("copy of zero bytes", D.ERR_BAD_LENGTH, lambda: _edit(_copies(), lambda i: _set(i.vertices[1], length=0)), 0, 0),
        ("copy past buffer end", D.ERR_BAD_LENGTH, lambda: _edit(_copies(), lambda i: _set(i.vertices[2], off_b=8064, length=256)), 0, 0),
        ("copy offset unaligned", D.ERR_BAD_ALIGN, lambda: _edit(_copies(), lambda i: _set(i.vertices[3], off_a=64)), 0, 0),
        ("buffer address unaligned", D.ERR_BAD_ALIGN, lambda: _edit(_copies(), lambda i: _set(i.buffers[1], addr=DATA_BASE + 0x1_0040)), 0, 0),
        ("buffer index past count", D.ERR_BAD_BUFFER, lambda: _edit(_copies(), lambda i: _set(i.vertices[2], buf_b=2)), 0, 0),
        ("send from remote buffer", D.ERR_BAD_BUFFER, lambda: _remote(send(buf_a=1)), 0, 0),
        ("put to local buffer", D.ERR_BAD_BUFFER, lambda: _remote(Vertex(opcode=D.OPC_PUT, comm=1, rank=1, buf_a=0, buf_b=0, length=256)), 0, 0),
        ("successor past count", D.ERR_BAD_SUCCESSOR, lambda: _edit(_base(), lambda i: _set(i.vertices[2], succ=[3, 6])), 0, 0),
        ("self edge", D.ERR_SELF_EDGE, lambda: _edit(_base(), lambda i: _set(i.vertices[3], succ=[4, 3])), 0, 0),
        ("root start not zero", D.ERR_BAD_SPAN, lambda: _header(_base(), root_start=1), 0, 0),
        ("span start skips an edge", D.ERR_BAD_SPAN, lambda: _edit(_base(), lambda i: _set(i.vertices[2], succ_start=4)), 0, 0),
        ("overlapping spans", D.ERR_BAD_SPAN, _span_overlap, 0, 0),
        ("overlapping spans, root at 0", D.ERR_BAD_SPAN, _span_overlap_tiled_root, 0, 0),
        ("edge in no span", D.ERR_BAD_SPAN, _uncovered_edge, 0, 0),
        ("span past edge count", D.ERR_BAD_SPAN, lambda: _edit(_base(), lambda i: _set(i.vertices[5], succ_count=1)), 0, 0),
        ("vertex not reached", D.ERR_UNREACHED, _unreached, 0, 0),
        # Images that must load
        ("any-source receive with the local rank", D.ERR_NONE, lambda: _remote(Vertex(opcode=D.OPC_RECV, comm=1, rank=0, any_source=True, buf_b=0, length=512)), 0, 0),
        ("in-place reduce", D.ERR_NONE, lambda: _remote(reduce(any_tag=True)), 0, 0),
        ("duplicate edges", D.ERR_NONE, lambda: _edit(_base(), lambda i: _set(i.vertices[1], succ=[2, 2, 5])), 0, 0),
        # First failure in stream order wins
        (
            "buffer before vertex",
            D.ERR_BAD_ALIGN,
            lambda: _edit(_copies(), lambda i: (_set(i.buffers[1], addr=DATA_BASE + 0x1_0040), _set(i.vertices[0], opcode=9))),
            0,
            0,
        ),
        (
            "vertex before edge",
            D.ERR_BAD_OPCODE,
            lambda: _edit(_base(), lambda i: (_set(i.vertices[3], opcode=8), _set(i.vertices[0], succ=[1, 9]))),
            0,
            0,
        ),
        (
            "lower vertex first",
            D.ERR_BAD_BUFFER,
            lambda: _edit(_copies(), lambda i: (_set(i.vertices[3], length=0), _set(i.vertices[1], buf_a=5))),
            0,
            0,
        ),
        (
            "lower edge first",
            D.ERR_SELF_EDGE,
            lambda: _edit(_base(), lambda i: (_set(i.vertices[1], succ=[2, 1]), _set(i.vertices[4], succ=[9]))),
            0,
            0,
        ),
    ]


async def _setup_comms(env):
    # Communicator 1: 4 ranks, local rank 0; communicator 3 ends at the rank map edge
    await env.set_comm(1, 4, 0, 100)
    await env.set_comm(3, 8, 0, D.RANKMAP_COUNT - 2)
    for rank in range(4):
        await env.set_peer(100 + rank, 7 + rank)


@top_test(cycles=800_000)
async def loader_rejections(dut):
    """Every loader check with its error code and detail, first failure in stream order."""
    env = await start(dut)
    await _setup_comms(env)
    for name, code, builder, addr_offset, length_delta in loader_cases():
        image = builder()
        addr, length = env.place_image(image)
        if addr_offset:
            addr += addr_offset
            env.write_host(addr, image.encode())
        (expect,) = await env.submit(load(addr, length + length_delta, env.next_cookie()))
        assert expect.error == code, f"{name}: model says {error_name(expect.error)}, case intends {error_name(code)}"
        cqe = await env.next_completion(limit=100_000)
        await env.write_reg(D.REG_CQ_HEAD, env.cq_head)
        try:
            env.check(cqe)
            dut._log.info("%s: %s detail %d as expected", name, error_name(cqe.error), cqe.detail)
        except AssertionError as failure:
            env.model.retire(cqe.cookie)
            env.soft(False, f"{name}: {failure}")
            await env.resync_load(expect, cqe)
            continue
        if cqe.status == D.ST_OK:
            await env.command(unload(cqe.handle, env.next_cookie()))

    # Every failed load released its handle
    handle = await env.load(_base())
    assert handle == 0, f"load after the rejections got handle {handle}"
    env.finish()


@top_test(cycles=300_000)
async def fetch_error(dut):
    """Image read errors give FETCH over later checks only, and free everything."""
    env = await start(dut)
    cases = [
        ("error in the vertex array", None, 4096),
        ("error in the header read", None, 0),
        ("bad vertex before the failing read", 2, 4096),
        ("bad vertex inside the failing read", 140, 4096),
        ("bad vertex after the failing read", 200, 4096),
    ]
    for name, bad_vertex, error_offset in cases:
        image = nop_tree(300)
        if bad_vertex is not None:
            image.vertices[bad_vertex].opcode = 12
        addr, length = env.place_image(image)
        env.inject_read_error(addr + error_offset, addr + error_offset + 128)
        (expect,) = await env.submit(load(addr, length, env.next_cookie()))
        dut._log.info("%s: model expects %s detail %d", name, error_name(expect.error), expect.detail)
        (cqe,) = await env.collect(1)
        env.mem.clear_errors()
        env.model.read_faults.clear()

    handle = await env.load(nop_tree(300))
    assert handle == 0, f"load after fetch errors got handle {handle}"
    assert (await env.run(handle)).status == D.ST_OK
    env.finish()


@top_test(cycles=600_000)
async def space_exhaustion(dut):
    """NO_VERTEX_SPACE and NO_EDGE_SPACE once the free lists run short, and release on failure.

    The edge half loads 65,536 edges and runs only at full size.
    """
    env = await start(dut)
    big_vertices = await env.load(_big(D.VERTEX_LIMIT, D.VERTEX_LIMIT), limit=300_000)
    dut._log.info("vertex pool holds 1,024 of 1,088 blocks")
    await env.command(load(*env.place_image(_big(65 * 16, 65 * 16)), env.next_cookie()))
    fits = await env.load(_big(64 * 16, 64 * 16))
    assert fits == 1, f"vertex load after a refusal got handle {fits}"
    await env.command(unload(big_vertices, env.next_cookie()), unload(fits, env.next_cookie()))
    if scale() < 1:
        dut._log.warning("edge half skipped at MDO_TOP_SCALE %s", scale())
    else:
        big_edges = await env.load(_big(1, D.EDGE_LIMIT), limit=300_000)
        dut._log.info("edge pool holds 1,024 of 1,088 blocks")
        await env.command(load(*env.place_image(_big(1, 65 * 64)), env.next_cookie()))
        fits = await env.load(_big(1, 64 * 64))
        assert fits == 1, f"edge load after a refusal got handle {fits}"
        await env.command(unload(big_edges, env.next_cookie()), unload(fits, env.next_cookie()))
    await check_counters(env)
    env.finish()


@top_test(cycles=200_000)
async def no_free_handle(dut):
    """With 64 handles loaded a LOAD completes NO_HANDLE; an UNLOAD makes room again."""
    env = await start(dut, read_latency=16, write_latency=8)
    image = nop_chain(2)
    handles = [await env.load(image) for _ in range(D.SCHED_COUNT)]
    assert handles == list(range(D.SCHED_COUNT)), f"handles {handles}"
    await env.command(load(*env.place_image(image), env.next_cookie()))
    await env.command(unload(37, env.next_cookie()))
    again = await env.load(image)
    assert again == 37, f"load after unloading handle 37 got {again}"
    await check_counters(env)
    env.finish()


# Capacity


async def run_all(env, handles):
    """Run every loaded schedule from one doorbell and check every completion and counter."""
    start = env.cycle
    await env.submit(*[run(handle, env.next_cookie()) for handle in handles])
    await env.collect(len(handles), limit=1_000_000)
    env.log.info("%d runs ended %d cycles after their submission began", len(handles), env.cycle - start)
    await check_counters(env)
    env.finish()


@top_test(cycles=2_000_000)
async def capacity_64_schedules(dut):
    """64 schedules of 256 operations and 1,024 edges load and all run at once."""
    env = await start(dut, read_latency=32, write_latency=16, cq_log2=7)
    count = max(2, int(D.SCHED_COUNT * scale()))
    dut._log.info("%d schedules of 256 operations and 1,024 edges", count)
    rand = rng("capacity")
    handles = []
    for index in range(count):
        handles.append(await env.load(random_dag(256, 1024, rand)))
        if index % 16 == 15:
            dut._log.info("%d schedules loaded", index + 1)
    assert handles == list(range(count)), f"handles {handles}"

    await run_all(env, handles)


def uneven_sizes(rand, parts, total, minimum):
    cuts = sorted(rand.sample(range(1, total - parts * minimum), parts - 1))
    sizes = [b - a + minimum for a, b in zip([0] + cuts, cuts + [total - parts * minimum])]
    assert sum(sizes) == total
    return sizes


@top_test(cycles=2_000_000)
async def capacity_uneven(dut):
    """An uneven set of schedules summing to 16,384 operations and 65,536 edges loads and runs at once."""
    env = await start(dut, read_latency=32, write_latency=16, cq_log2=7)
    rand = rng("uneven")
    parts = D.SCHED_COUNT if scale() >= 1 else max(4, int(D.SCHED_COUNT * scale()))
    vertices = int(D.VERTEX_LIMIT * min(1.0, scale()))
    edges = int(D.EDGE_LIMIT * min(1.0, scale()))
    vertex_sizes = uneven_sizes(rand, parts, vertices, 1)
    extra = uneven_sizes(rand, parts, edges - vertices, 0) if edges > vertices + parts else [0] * parts
    handles = []
    for index, (count, spare) in enumerate(zip(vertex_sizes, extra)):
        image = random_dag(count, count + spare, rand)
        handles.append(await env.load(image))
        if index % 16 == 15:
            dut._log.info("%d schedules loaded", index + 1)
    dut._log.info("loaded %d operations and %d edges in %d schedules", vertices, edges, parts)
    assert handles == list(range(parts)), f"handles {handles}"

    await run_all(env, handles)


# Rings


@top_test(cycles=200_000)
async def completion_ring_wrap(dut):
    """The completion ring wraps with a phase flip and never overwrites an unread entry."""
    env = await start(dut, cq_log2=2)
    size = 4

    # Fill the ring without releasing entries: only size - 1 completions fit
    commands = [run(20 + i, env.next_cookie()) for i in range(6)]
    await env.submit(*commands)
    await ClockCycles(dut.clk, 3000)
    tail = await env.read_reg(D.REG_CQ_TAIL)
    assert tail == size - 1, f"CQ_TAIL {tail} with the ring full, expected {size - 1}"
    stale = env.mem.read(CQ_BASE + 32 * (size - 1), 32)
    assert stale == bytes(32), "engine wrote the slot that would overrun the head"
    seen = await env.collect(6)
    phases = [(cqe.slot, cqe.phase) for cqe in seen]
    assert phases == [(0, 1), (1, 1), (2, 1), (3, 1), (0, 0), (1, 0)], f"slots and phases {phases}"

    # Several more passes
    for _ in range(5):
        await env.command(*[run(30, env.next_cookie()) for _ in range(3)])
    await check_counters(env, (D.CNT_COMMANDS, D.CNT_COMPLETIONS))
    env.finish()


@top_test(cycles=300_000)
async def doorbells_during_fetch(dut):
    """Doorbells written while a ring fetch is in flight: every command runs once, in order."""
    env = await start(dut, read_latency=300, sq_log2=3, cq_log2=6)
    rand = rng("doorbell")
    total = 40
    commands = [run(40 + i % 20, env.next_cookie()) for i in range(total)]
    posted = 0
    while posted < total:
        burst = min(rand.randint(1, 3), total - posted)
        for command in commands[posted : posted + burst]:
            await env.post(command)
        posted += burst
        await env.doorbell()
        await ClockCycles(dut.clk, rand.choice((1, 2, 5, 40, 150)))
    seen = await env.collect(total)
    cookies = [cqe.cookie for cqe in seen]
    assert sorted(cookies) == sorted(c.cookie for c in commands), "a command ran twice or not at all"
    head = await env.read_reg(D.REG_SQ_HEAD)
    assert head == env.sq_tail, f"SQ_HEAD {head}, tail {env.sq_tail}"
    await check_counters(env, (D.CNT_COMMANDS, D.CNT_COMPLETIONS))
    env.finish()


# Collective images


@top_test(cycles=300_000)
async def collective_images_load(dut):
    """Ring and recursive-doubling allreduce, binomial broadcast and neighbor exchange images validate."""
    env = await start(dut)
    ranks = 4
    await env.set_comm(0, ranks, 1, 0)
    for rank in range(ranks):
        await env.set_peer(rank, 10 + rank)
    fmt = D.FMT_FP64 if variant() == D.VARIANT_H else D.FMT_BF16
    neighbors = {0: [1, 3], 1: [0, 2], 2: [1], 3: [0]}
    images = [
        ring_allreduce(ranks, 1, 64 * 1024, fmt=fmt),
        recursive_doubling_allreduce(ranks, 1, 16 * 1024, fmt=fmt),
        binomial_broadcast(ranks, 1, 8 * 1024),
        sparse_neighbor_exchange(ranks, 1, neighbors, 4096),
    ]
    for image in images:
        handle = await env.load(image)
        assert handle is not None
    env.finish()
