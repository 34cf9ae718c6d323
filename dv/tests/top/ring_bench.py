"""Completion ring after failed writes and fatal errors, and CONTROL.ENABLE with fetched commands."""

from cocotbext.axi import AxiResp

from host_bench import SLOW_BASE, IrqContent, PortLog, bad_handle, set_irq, wait_cq_settled
from mdo_clock import ClockCycles
from mdo_compile import nop_chain
from mdo_defs import D
from mdo_env import CQ_BASE, SQ_BASE, start, top_test
from mdo_ring import CQE_BYTES, SQE_BYTES, Command, load, run, unload
from model import CompletionRing


def cq_address(addr):
    return addr is not None and CQ_BASE <= addr < CQ_BASE + (CQE_BYTES << 16)


def sq_line(slot):
    return SQ_BASE + slot * SQE_BYTES // D.BEAT_BYTES * D.BEAT_BYTES


class FailCompletionWrite:
    """Answer the n-th completion write from now with an error response, every other write as before."""

    def __init__(self, mem, index, resp):
        self.answer = mem.write_response
        self.index = index
        self.resp = resp
        self.count = 0
        mem.write_response = self

    def __call__(self, addr):
        if cq_address(addr):
            self.count += 1
            if self.count == self.index:
                return self.resp
        return self.answer(addr)


async def post_entries(env, commands):
    """Write submission entries outside the model and ring one doorbell."""
    for command in commands:
        await env._sq_space()
        env.mem.write(SQ_BASE + env.sq_tail * SQE_BYTES, command.encode())
        env.sq_tail = (env.sq_tail + 1) % (1 << env.sq_log2)
    await env.doorbell()


async def ring_state(env):
    return {
        "CQ_TAIL": await env.read_reg(D.REG_CQ_TAIL),
        "COMPLETIONS": await env.read_counter(D.CNT_COMPLETIONS),
        "FATAL_CAUSE": await env.read_reg(D.REG_FATAL_CAUSE),
    }


def check_against(env, name, seen, ring):
    want = {"CQ_TAIL": ring.tail, "COMPLETIONS": ring.completions, "FATAL_CAUSE": ring.fatal_cause}
    for key, value in want.items():
        env.soft(seen[key] == value, f"{name}: {key} is {seen[key]}, the model gives {value}")
    env.log.info("%s: %s, model %s, %d responses dropped", name, seen, want, ring.dropped)


def responses_since(log, cycle):
    """Completion write responses from `cycle` on, in write order, as model events."""
    return [(seen, "response", resp == 0) for seen, addr, resp in log.responses if seen >= cycle and cq_address(addr)]


def cq_writes_before(log, since, cycle):
    return [entry for entry in log.cq_writes(since) if entry[0] < cycle]


async def restart(env, name):
    """Reset, clear the faults and check that a run completes."""
    await env.reset()
    env.mem.__dict__.pop("write_response", None)
    env.clear_errors()
    env.mem.slow_reads.clear()
    await env.setup_rings()
    handle = await env.load(nop_chain(4))
    cqe = await env.run(handle)
    env.soft(cqe.status == D.ST_OK, f"{name}: run after reset completed {cqe}")


# Failed completion write among several in flight


@top_test(cycles=120_000)
async def cq_write_error_in_flight(dut):
    """Four completion writes in flight; the second fails with SLVERR, then DECERR, and the others are OKAY."""
    env = await start(dut, read_latency=16, write_latency=300)
    log = PortLog(env)
    IrqContent(env)
    count = 4
    for resp in (AxiResp.SLVERR, AxiResp.DECERR):
        name = f"completion write {resp.name}"
        # Start the interrupt count from zero, so that a late response counted by mistake raises a message.
        # The entry is seen in memory before its write response, so wait for CQ_TAIL before enabling.
        await set_irq(env, False, 2, 0)
        await env.command(bad_handle(env))
        await wait_cq_settled(env)
        await set_irq(env, True, 2, 0)
        before = await ring_state(env)
        failing = (env.cq_head + 1) % (1 << env.cq_log2)
        FailCompletionWrite(env.mem, 2, resp)
        mark = env.cycle
        await post_entries(env, [bad_handle(env) for _ in range(count)])
        await ClockCycles(dut.clk, 2000)

        # Compare the ring registers with the model fed the responses seen
        events = responses_since(log, mark)
        ring = CompletionRing(env.cq_log2, before["CQ_TAIL"], before["COMPLETIONS"]).replay(events)
        seen = await ring_state(env)
        check_against(env, name, seen, ring)
        env.soft(seen["CQ_TAIL"] == failing, f"{name}: CQ_TAIL {seen['CQ_TAIL']} does not point at the failed entry {failing}")
        failed_at = [cycle for cycle, _, okay in events if not okay]
        env.soft(bool(failed_at), f"{name}: no completion write failed, so the case was not built")
        in_flight = cq_writes_before(log, mark, failed_at[0]) if failed_at else []
        later = [cycle for cycle, _, _ in events if failed_at and cycle > failed_at[0]]
        env.log.info("%s: %d completion writes issued before the error response, %d responses after it", name, len(in_flight), len(later))
        env.soft(len(in_flight) >= 3 and later, f"{name}: {len(in_flight)} completion writes in flight at the error and {len(later)} responses after it")

        # Check the forced interrupt is the last one
        if failed_at:
            irqs = log.irq_writes(failed_at[0])
            env.soft(len(irqs) == 1, f"{name}: {len(irqs)} interrupt writes after the error response, expected the forced one")
        status = await env.read_reg(D.REG_STATUS)
        env.soft(status >> D.STATUS_FATAL_BIT & 1, f"{name}: STATUS.FATAL not set")
        await restart(env, name)
    env.finish()


# Responses that arrive after a fatal error of another cause


@top_test(cycles=120_000)
async def cq_responses_after_sq_fatal(dut):
    """Completion writes in flight when a submission read fails; one of them fails with DECERR afterwards."""
    env = await start(dut, read_latency=16, write_latency=600)
    log = PortLog(env)
    IrqContent(env)
    name = "responses after a submission read error"
    await set_irq(env, True, 2, 0)
    before = await ring_state(env)

    # Fail the third completion write, whose response comes after the fatal error
    count = 4
    FailCompletionWrite(env.mem, 3, AxiResp.DECERR)
    mark = env.cycle
    await post_entries(env, [bad_handle(env) for _ in range(count)])
    for _ in range(400):
        if len(log.cq_writes(mark)) >= count:
            break
        await ClockCycles(dut.clk, 1)
    env.soft(len(log.cq_writes(mark)) >= count, f"{name}: {len(log.cq_writes(mark))} of {count} completion writes issued")

    # Fail the next submission read while the writes wait for their responses
    slot = env.sq_tail
    env.mem.inject_read_error(sq_line(slot), sq_line(slot) + D.BEAT_BYTES, AxiResp.SLVERR)
    errors = len(log.read_errors)
    await post_entries(env, [bad_handle(env)])
    for _ in range(400):
        if len(log.read_errors) > errors:
            break
        await ClockCycles(dut.clk, 1)
    env.soft(len(log.read_errors) > errors, f"{name}: the failing submission read was never answered")
    fault = log.read_errors[errors][0] if len(log.read_errors) > errors else env.cycle
    await ClockCycles(dut.clk, 2000)

    # Compare with the model
    events = responses_since(log, mark) + [(fault, "fatal", D.FATAL_SQ_READ)]
    ring = CompletionRing(env.cq_log2, before["CQ_TAIL"], before["COMPLETIONS"]).replay(events)
    seen = await ring_state(env)
    check_against(env, name, seen, ring)
    late = [cycle for cycle, kind, _ in events if kind == "response" and cycle > fault]
    env.soft(len(late) == count, f"{name}: {len(late)} of {count} completion responses came after the fatal error, so the case was not built")
    env.soft(any(not okay for _, kind, okay in events if kind == "response"), f"{name}: no late response failed")
    irqs = log.irq_writes(fault)
    env.soft(len(irqs) == 1, f"{name}: {len(irqs)} interrupt writes after the fatal error, expected the forced one")
    await restart(env, name)
    env.finish()


# Commands fetched but not taken when CONTROL.ENABLE is cleared


@top_test(cycles=120_000)
async def enable_cleared_with_fetched_commands(dut):
    """ENABLE cleared while a slow LOAD holds fetched commands behind it; they are taken in order once it is set again."""
    env = await start(dut, read_latency=16, write_latency=8)
    log = PortLog(env)
    slow = 2500
    env.mem.set_read_latency(SLOW_BASE, SLOW_BASE + 0x10_0000, slow)
    image = nop_chain(6)
    addr, length = env.place_image(image, SLOW_BASE)
    head_before = await env.read_reg(D.REG_SQ_HEAD)
    commands_before = await env.read_counter(D.CNT_COMMANDS)

    # Queue a LOAD and five commands behind it in one doorbell
    load_expect = await env.post(load(addr, length, env.next_cookie()))
    handle = load_expect.handle
    behind = [
        run(handle, env.next_cookie()),
        bad_handle(env, 50),
        unload(51, env.next_cookie()),
        Command(9, 0, env.next_cookie()),
        bad_handle(env, 52),
    ]
    expects = [await env.post(command) for command in behind]
    tail = env.sq_tail
    mark = env.cycle
    await env.doorbell()

    # Clear ENABLE once the LOAD reads its image
    for _ in range(2000):
        if env.mem.reads_in(SLOW_BASE, SLOW_BASE + length):
            break
        await ClockCycles(dut.clk, 1)
    env.soft(bool(env.mem.reads_in(SLOW_BASE, SLOW_BASE + length)), "the LOAD never read its image")
    await env.write_reg(D.REG_CONTROL, 0)
    cleared = env.cycle
    read_slots = {slot for _, _, line, beats in log.sq_reads(mark) for slot in range(head_before, tail) if line <= SQ_BASE + slot * SQE_BYTES < line + beats * D.BEAT_BYTES}
    dut._log.info("ENABLE cleared at cycle %d with entries %s of %d to %d read", cleared, sorted(read_slots), head_before, tail - 1)
    env.soft(len(read_slots) > 1, "no command behind the LOAD was read before ENABLE was cleared, so the case was not built")

    # Check that the LOAD completes and nothing behind it is taken
    (cqe,) = await env.collect(1, limit=slow + 4000)
    env.soft(cqe.cookie == load_expect.cookie, f"first completion {cqe}, expected the LOAD")
    extra = await env.post(bad_handle(env, 53))
    await env.doorbell()
    await ClockCycles(dut.clk, 3000)
    head = await env.read_reg(D.REG_SQ_HEAD)
    env.soft(head == head_before + 1, f"SQ_HEAD is {head} with ENABLE clear, expected {head_before + 1} (past the LOAD only)")
    taken = await env.read_counter(D.CNT_COMMANDS)
    env.soft(taken == commands_before + 1, f"{taken - commands_before} commands taken with ENABLE clear, expected 1")
    held = {expect.cookie for expect in expects + [extra]}
    late = [entry for _, entry, _ in log.cq_written if entry.cookie in held]
    env.soft(not late, f"completions written with ENABLE clear: {[str(entry) for entry in late[:3]]}")
    fetched = [entry for entry in log.sq_reads(cleared) if entry[2] <= SQ_BASE + tail * SQE_BYTES < entry[2] + entry[3] * D.BEAT_BYTES]
    env.soft(not fetched, f"the entry written with ENABLE clear was fetched: {fetched[:2]}")
    dut._log.info("with ENABLE clear: SQ_HEAD %d, %d commands taken, %d held completions written", head, taken - commands_before, len(late))

    # Set ENABLE again; every held command and the new one complete once, in ring order
    await env.write_reg(D.REG_CONTROL, 1 << D.CONTROL_ENABLE_BIT)
    seen = await env.collect(len(behind) + 1, limit=8000)
    immediate = [expect.cookie for expect in expects + [extra] if expect.opcode != D.CMD_RUN]
    order = [entry.cookie for entry in seen if entry.cookie in immediate]
    env.soft(order == immediate, f"commands completed in the order {[hex(c) for c in order]}, ring order {[hex(c) for c in immediate]}")
    head = await env.read_reg(D.REG_SQ_HEAD)
    env.soft(head == env.sq_tail, f"SQ_HEAD is {head} after ENABLE was set, expected {env.sq_tail}")
    taken = await env.read_counter(D.CNT_COMMANDS)
    env.soft(taken == commands_before + len(behind) + 2, f"{taken - commands_before} commands taken, expected {len(behind) + 2}")

    # Check that no entry was read twice
    for slot in range(head_before, env.sq_tail):
        reads = [entry for entry in log.sq_reads(mark) if entry[2] <= SQ_BASE + slot * SQE_BYTES < entry[2] + entry[3] * D.BEAT_BYTES]
        env.soft(len(reads) == 1, f"submission entry {slot} read {len(reads)} times")
    env.finish()
