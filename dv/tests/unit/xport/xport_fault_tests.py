"""Transport interface under faults: timeouts beside a completion in every cycle, a GET timeout
beside PUT completions, a reset in the middle of traffic, and an abort with a GET outstanding."""

import logging
from collections import Counter

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from mdo_defs import D
from xport_env import BEAT_BYTES, WR_READ, WR_SEND_INLINE, WR_WRITE, Env, get_pieces, rdma_desc
from xport_tests import ctl_msg, read_req

ERR_TRANSPORT = D.ERR_TRANSPORT
ERR_WR_TIMEOUT = D.ERR_WR_TIMEOUT
TIMEOUT_SLACK = 512

log = logging.getLogger("cocotb.xport_fault")
log.setLevel(logging.INFO)


@cocotb.test()
async def test_timeout_beside_completions(dut):
    """Six work requests fall due while completions arrive in every cycle, most of them with
    reports of their own. Each timeout is reported between WR_TIMEOUT and WR_TIMEOUT + 512 cycles
    after its acceptance, and every completion reports exactly once."""
    timeout = 200
    env = Env(dut, seed=51)
    await env.start(wr_timeout=timeout)
    await env.load_credits(64, 192)
    rng = env.rng

    # Build the plan, one unique peer per request
    plan = {}
    reads = []
    controls = []
    stuck_reads = {5: 13, 250: 14, 420: 15}
    stuck_controls = {10: 10, 250: 11, 450: 12}
    for index in range(900):
        peer = 1000 + index
        sched = stuck_reads.get(index, rng.randrange(8))
        request = read_req(100 + index, sched, 0x100_0000 + 0x800 * index, 128, peer=peer,
                           run=rng.randrange(256))
        status = None if index in stuck_reads else rng.randrange(1, 256)
        plan[peer] = {"kind": "read", "request": request, "status": status, "delay": rng.randrange(3, 13)}
        reads.append(request)
    for index in range(800):
        peer = 3000 + index
        sched = stuck_controls.get(index, rng.randrange(8))
        request = ctl_msg(peer, sched, index, run=rng.randrange(256))
        if index in stuck_controls:
            status = None
        else:
            status = rng.randrange(1, 256) if rng.random() < 0.3 else 0
        plan[peer] = {"kind": "control", "request": request, "status": status, "delay": rng.randrange(3, 13)}
        controls.append(request)
    env.rcv_rd.queue.extend(reads)

    async def feed_controls():
        for request in controls:
            while rng.random() < 0.5:
                await RisingEdge(dut.clk)
            (env.snd_ctl if rng.random() < 0.5 else env.rcv_ctl).queue.append(request)
            await RisingEdge(dut.clk)

    async def finish(tag, item):
        await env.cycles(item["delay"])
        await env.complete(tag, status=item["status"])

    # Transport model: complete everything but the stuck requests
    async def transport():
        seen = 0
        while True:
            await RisingEdge(dut.clk)
            while seen < len(env.wrs):
                wr = env.wrs[seen]
                seen += 1
                item = plan[wr["peer"]]
                item["tag"] = wr["tag"]
                item["accepted"] = wr["cycle"]
                if item["status"] is not None:
                    cocotb.start_soon(finish(wr["tag"], item))

    cocotb.start_soon(feed_controls())
    cocotb.start_soon(transport())
    completing = [item for item in plan.values() if item["status"] is not None]
    stuck = [item for item in plan.values() if item["status"] is None]
    log.info("%d requests, %d of them never completed", len(plan), len(stuck))
    await env.wait_for(lambda: len(env.wrs) == len(plan), limit=6000, what="every work request")
    await env.wait_for(lambda: len(env.cpl_takes) >= len(completing), limit=2000, what="every completion")
    await env.wait_for(lambda: len(env.timeouts) >= len(stuck), limit=3000, what="every timeout")
    await env.cycles(600)

    # Load check: a completion in every cycle around each due time
    taken_cycles = {cycle for cycle, _ in env.cpl_takes}
    for item in stuck:
        due = item["accepted"] + timeout
        window = range(due, due + 64)
        busy = sum(1 for cycle in window if cycle in taken_cycles)
        log.info("schedule %d due at cycle %d: completions in %d of the 64 cycles after",
                 item["request"]["sched"], due, busy)
        assert busy >= 60, f"the load left {64 - busy} idle cycles after cycle {due}"

    # Timeout reports against the specification's window
    late = []
    for item in stuck:
        sched = item["request"]["sched"]
        reports = [cycle for cycle, s, e in env.aborts if s == sched and e == ERR_WR_TIMEOUT]
        assert len(reports) == 1, f"schedule {sched}: {len(reports)} timeout reports"
        waited = reports[0] - item["accepted"]
        late.append(waited - timeout)
        log.info("schedule %d (%s): timeout reported %d cycles after acceptance, %d past WR_TIMEOUT",
                 sched, item["kind"], waited, waited - timeout)
        if item["kind"] == "read":
            done = [cycle for cycle, slot, error in env.dones if slot == item["request"]["slot"]]
            assert done == reports, f"slot {item['request']['slot']}: piece reports {done}"
    log.info("latest timeout report: %d cycles past WR_TIMEOUT", max(late))
    assert 0 <= min(late) and max(late) <= TIMEOUT_SLACK, \
        f"timeouts reported {sorted(late)} cycles past WR_TIMEOUT {timeout}, outside 0 to {TIMEOUT_SLACK}"
    assert len(env.timeouts) == len(stuck)

    # Every report against the plan
    expected_dones = Counter((item["request"]["slot"], 1) for item in plan.values() if item["kind"] == "read")
    expected_aborts = Counter()
    for item in plan.values():
        request = item["request"]
        if item["status"] is None:
            expected_aborts[(request["sched"], ERR_WR_TIMEOUT, request["run"])] += 1
        elif item["status"] != 0:
            expected_aborts[(request["sched"], ERR_TRANSPORT, request["run"])] += 1
    got_dones = Counter((slot, error) for _, slot, error in env.dones)
    got_aborts = Counter((s, e, r) for (_, s, e), r in zip(env.aborts, env.abort_runs))
    assert got_dones == expected_dones, \
        f"piece reports differ: {(got_dones - expected_dones) + (expected_dones - got_dones)}"
    assert got_aborts == expected_aborts, \
        f"error reports differ: {(got_aborts - expected_aborts) + (expected_aborts - got_aborts)}"

    # Report latency of read completions
    done_at = {slot: cycle for cycle, slot, _ in env.dones}
    waits = []
    for item in completing:
        if item["kind"] != "read":
            continue
        taken = min(cycle for cycle, tag in env.cpl_takes if tag == item["tag"] and cycle > item["accepted"])
        waits.append(done_at[item["request"]["slot"]] - taken)
    log.info("read completions reported %d to %d cycles after their handshake", min(waits), max(waits))

    # The orphans' completions free their tags and report nothing
    reports = (len(env.dones), len(env.aborts))
    for item in stuck:
        await env.complete(item["tag"], status=0)
    await env.cycles(400)
    assert (len(env.dones), len(env.aborts)) == reports, "an orphan's completion reported"
    assert int(dut.xp_idle.value) == 1 and int(dut.xp_busy.value) == 0
    env.check_clean()


@cocotb.test()
async def test_get_timeout_beside_puts(dut):
    """A GET piece falls due while PUTs complete as fast as the unit issues them. Its timeout
    reaches the abort port within WR_TIMEOUT + 512 cycles, the GET never completes, every PUT
    completes exactly once, and the late completion of the piece frees its tag."""
    timeout = 150
    env = Env(dut, seed=54)
    await env.start(wr_timeout=timeout)
    await env.load_credits(4, 64)
    env.rdma.queue.append({"desc": rdma_desc(20, 7, D.OPC_GET, 30, 1024, 0x7_0000, 0x55_0000)})
    puts = 400
    for n in range(puts):
        env.rdma.queue.append({"desc": rdma_desc(21 + n % 4, 100 + n, D.OPC_PUT, 31, 256,
                                                 0x8_0000 + 0x100 * n, 0x66_0000 + 0x100 * n)})

    # Transport model: complete every RDMA write three cycles after it is accepted
    async def transport():
        seen = 0
        while True:
            await RisingEdge(dut.clk)
            while seen < len(env.wrs):
                wr = env.wrs[seen]
                seen += 1
                if wr["opcode"] == WR_WRITE:
                    cocotb.start_soon(late(wr["tag"]))

    async def late(tag):
        await env.cycles(3)
        await env.complete(tag)

    cocotb.start_soon(transport())
    await env.wait_for(lambda: len(env.cpl.items) == puts, limit=8000, what="every PUT")
    await env.wait_for(lambda: env.timeouts, limit=2000, what="the timeout of the GET piece")
    await env.cycles(50)

    read = [w for w in env.wrs if w["opcode"] == WR_READ]
    assert len(read) == 1 and (read[0]["local"], read[0]["length"]) == (0x7_0000, 1024)
    due = read[0]["cycle"] + timeout
    taken_cycles = {cycle for cycle, _ in env.cpl_takes}
    busy = sum(1 for cycle in range(due, due + 64) if cycle in taken_cycles)
    reports = [cycle for cycle, s, e in env.aborts if (s, e) == (20, ERR_WR_TIMEOUT)]
    waited = reports[0] - read[0]["cycle"] if reports else None
    log.info("GET piece due at cycle %d with completions in %d of the 64 cycles after, timeout "
             "reported %s cycles after acceptance", due, busy, waited)
    assert [(s, e) for _, s, e in env.aborts] == [(20, ERR_WR_TIMEOUT)]
    assert len(env.timeouts) == 1
    assert timeout <= waited <= timeout + TIMEOUT_SLACK
    got = sorted((c["sched"], c["vertex"]) for c in env.cpl.items)
    assert got == sorted((21 + n % 4, 100 + n) for n in range(puts)), "PUT completions differ"
    writes = [w for w in env.wrs if w["opcode"] == WR_WRITE]
    assert len(writes) == puts and all(w["length"] == 256 for w in writes)

    await env.complete(read[0]["tag"], status=0)
    await env.cycles(300)
    assert len(env.cpl.items) == puts, "the timed-out GET completed"
    assert len(env.aborts) == 1
    assert int(dut.xp_idle.value) == 1 and int(dut.xp_busy.value) == 0
    env.check_clean()


STREAM_OUTPUTS = ("m_axis_wr_tvalid", "m_axis_ctl_tvalid", "s_axis_cpl_tready", "s_axis_ctl_tready",
                  "s_axis_rxd_tready", "xp_snd_ctl_ready", "xp_rcv_ctl_ready", "xp_rcv_rd_ready",
                  "xp_dsp_ready", "xp_snd_msg_valid", "xp_rcv_msg_valid", "xp_rxd_valid", "xp_cpl_valid",
                  "xp_rcv_rd_done_valid", "xp_abort_valid", "xp_cnt_timeout", "xp_idle", "xp_init_done")
HANDSHAKES = (("m_axis_wr_tvalid", "m_axis_wr_tready"), ("m_axis_ctl_tvalid", "m_axis_ctl_tready"),
              ("s_axis_cpl_tvalid", "s_axis_cpl_tready"), ("s_axis_ctl_tvalid", "s_axis_ctl_tready"),
              ("s_axis_rxd_tvalid", "s_axis_rxd_tready"), ("snd_ctl_valid", "xp_snd_ctl_ready"),
              ("rcv_ctl_valid", "xp_rcv_ctl_ready"), ("rcv_rd_valid", "xp_rcv_rd_ready"),
              ("dsp_rdma_valid", "xp_dsp_ready"), ("xp_snd_msg_valid", "snd_msg_ready"),
              ("xp_rcv_msg_valid", "rcv_msg_ready"), ("xp_rxd_valid", "mov_rxd_ready"),
              ("xp_cpl_valid", "rsv_xp_cpl_ready"))


def quiet_check(dut, when):
    """Every valid and ready output is low and xp_busy is 0."""
    high = [name for name in STREAM_OUTPUTS if int(getattr(dut, name).value)]
    assert not high, f"{when}: {high} high in reset"
    assert int(dut.xp_busy.value) == 0, f"{when}: xp_busy {int(dut.xp_busy.value):#x} in reset"


def transfers(dut):
    return [valid for valid, ready in HANDSHAKES
            if int(getattr(dut, valid).value) and int(getattr(dut, ready).value)]


@cocotb.test()
async def test_reset_in_traffic(dut):
    """A reset arrives with reads outstanding, a response half delivered, completions, incoming
    messages and outgoing work requests waiting. No port takes a transfer while rst_n is low. The
    streams open a cycle after engine_ready, and the first transfers after the reset find nothing
    outstanding: the old completion and beats are dropped, no credit is in use, and no old request
    leaves or times out."""
    timeout = 150
    env = Env(dut, seed=52, stream_reset=False)
    await env.start(wr_timeout=timeout)
    await env.load_credits(8, 8)

    log.info("traffic before the reset")
    for slot in range(4):
        env.rcv_rd.queue.append(read_req(slot + 1, 1, 0x1_0000 + 0x800 * slot, 1024, peer=100 + slot))
    await env.wait_for(lambda: len(env.wrs) == 4, what="four reads")
    old_tags = [wr["tag"] for wr in env.wrs]
    await env.respond(old_tags[0], 1024)
    await env.complete(old_tags[0])
    await env.wait_for(lambda: len(env.dones) == 1, what="first piece report")
    env.rxd.stalled = True
    env.snd_msg.stalled = True
    cocotb.start_soon(env.respond(old_tags[1], 1024))
    for ident in range(8):
        await env.message((ident << 64) | D.MSG_RCV_RDY, peer=200 + ident)
    env.pause(env.wr_sink, iter(lambda: True, None))
    env.pause(env.ctl_sink, iter(lambda: True, None))
    for ident in range(4):
        env.snd_ctl.queue.append(ctl_msg(300 + ident, 2, ident))
    env.rcv_rd.queue.append(read_req(9, 1, 0x2_0000, 256, peer=400))
    await env.cycles(30)
    for tag in old_tags[2:] + [70, 71, 72, 73]:
        cocotb.start_soon(env.complete(tag, status=3))
    await env.cycles(1)
    forwarded = len(env.rxd.items)
    assert int(dut.xp_busy.value) >> 1 & 1, "no read outstanding before the reset"
    assert forwarded < 16, "the second response finished before the reset"

    log.info("reset between two clock edges")
    await Timer(700, unit="ps")
    dut.rst_n.value = 0
    dut.engine_ready.value = 0
    env.reset_model()
    waiting = []
    for port in (env.snd_ctl, env.rcv_ctl, env.rcv_rd):
        waiting += ([port.current] if port.current is not None else []) + list(port.queue)
    await Timer(100, unit="ps")
    quiet_check(dut, "right after rst_n fell")
    env.pause(env.wr_sink, iter(lambda: False, None))
    env.pause(env.ctl_sink, iter(lambda: False, None))
    env.rxd.stalled = False
    env.snd_msg.stalled = False
    offered = set()
    for cycle in range(6):
        await RisingEdge(dut.clk)
        await ReadOnly()
        quiet_check(dut, f"reset cycle {cycle}")
        moved = transfers(dut)
        assert not moved, f"reset cycle {cycle}: transfer on {moved}"
        offered |= {valid for valid, _ in HANDSHAKES if int(getattr(dut, valid).value)}
    log.info("offered during the reset: %s", sorted(offered))
    assert {"s_axis_cpl_tvalid", "s_axis_ctl_tvalid", "s_axis_rxd_tvalid", "snd_ctl_valid",
            "rcv_rd_valid"} <= offered, f"the reset saw only {sorted(offered)} offered"

    log.info("release with engine_ready at once")
    await Timer(700, unit="ps")
    dut.rst_n.value = 1
    dut.engine_ready.value = 1
    released = env.cycle
    wrs_before = len(env.wrs)
    dones_before = len(env.dones)
    aborts_before = len(env.aborts)
    ctl_before = len(env.ctl_takes)
    beats_before = len(env.beats)
    await ReadOnly()
    moved = transfers(dut)
    assert not moved, f"cycle of the release: transfer on {moved}"
    for cycle in range(3):
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert int(dut.s_axis_cpl_tready.value) == 1, f"cycle {cycle + 1} after the release: completions refused"
    await RisingEdge(dut.clk)
    first_cpl = min(cycle for cycle, _ in env.cpl_takes if cycle > released)
    log.info("first completion after the release taken %d cycles after it", first_cpl - released)

    # Drain what the transport failed to flush
    await env.wait_for(lambda: env.cpl_src.idle() and env.rxd_src.idle() and env.ctl_src.idle()
                       and not int(dut.s_axis_rxd_tvalid.value), what="old transfers")
    await env.cycles(timeout + TIMEOUT_SLACK + 50)
    assert len(env.wrs) == wrs_before, "a work request left after the reset without a credit"
    assert len(env.beats) == beats_before, "a control beat from before the reset left after it"
    assert len(env.dones) == dones_before and len(env.aborts) == aborts_before, \
        "a completion or timeout from before the reset reported after it"
    assert not [c for c in env.timeouts if c > released], "a request from before the reset timed out"
    assert len(env.rxd.items) == forwarded, "beats of a response from before the reset reached the mover"
    messages = [data for cycle, data in env.ctl_takes[ctl_before:]]
    delivered = [m["data"] for m in env.snd_msg.items if m["cycle"] > released]
    log.info("%d messages taken after the reset, %d delivered", len(messages), len(delivered))
    assert messages and delivered == messages, "messages taken after the reset were not delivered in order"
    assert int(dut.xp_busy.value) == 0 and int(dut.xp_idle.value) == 1

    log.info("credits load and the %d requests held through the reset leave", len(waiting))
    await env.load_credits(8, 8)
    await env.wait_for(lambda: len(env.wrs) == wrs_before + len(waiting), what="the held requests")
    await env.cycles(20)
    fresh = env.wrs[wrs_before:]
    assert len(env.wrs) == wrs_before + len(waiting), "a request from before the reset left after it"
    assert sorted(w["peer"] for w in fresh) == sorted(r["peer"] for r in waiting)
    inline = [w for w in fresh if w["opcode"] == WR_SEND_INLINE]
    post = env.beats[beats_before:]
    assert len(post) == len(inline), f"{len(post)} control beats for {len(inline)} SEND_INLINE"
    for wr, beat in zip(inline, post):
        assert (beat >> 32) & 0xFFFF == wr["peer"], f"beat {beat >> 256} paired with the request of peer {wr['peer']}"
    for wr in fresh:
        if wr["opcode"] == WR_READ:
            await env.respond(wr["tag"], wr["length"])
        await env.complete(wr["tag"])
    await env.cycles(40)
    reads_after = [w for w in fresh if w["opcode"] == WR_READ]
    assert len(env.dones) == dones_before + len(reads_after)
    assert len(env.rxd.items) == forwarded + sum(-(-w["length"] // BEAT_BYTES) for w in reads_after)
    assert int(dut.xp_idle.value) == 1 and int(dut.xp_busy.value) == 0
    env.check_clean()


@cocotb.test()
async def test_abort_during_get(dut):
    """A schedule aborts with a GET half issued, one piece's response kept before the abort, and
    later pieces answered, failed or left to complete during it. The GET stops splitting, its later
    beats are dropped, it never completes, and the schedule goes idle once its last read completes
    and its last kept response is written. A GET of another schedule runs through, and a new GET of
    the aborted schedule works after the abort."""
    env = Env(dut, seed=53)
    await env.start()
    await env.load_credits(4, 2)
    env.rxd.ready_p = 0.8
    local, remote, length = 0x4_0200, 0x88_0000, 12000
    pieces = get_pieces(local, remote, length)
    other = (0x9_0000, 0x77_0000, 5000)
    env.rdma.queue.append({"desc": rdma_desc(5, 41, D.OPC_GET, 9, length, local, remote)})
    env.rdma.queue.append({"desc": rdma_desc(6, 42, D.OPC_GET, 10, other[2], other[0], other[1])})
    acked = []
    completed = []
    busy = {}

    # Mover model: acknowledge each written response 30 cycles after its last beat
    async def mover():
        seen = 0
        while True:
            await RisingEdge(dut.clk)
            busy[env.cycle] = int(dut.xp_busy.value) >> 5 & 1
            while seen < len(env.rxd.items):
                beat = env.rxd.items[seen]
                seen += 1
                if beat["last"]:
                    env.wdone_plan.append((env.cycle + 30, beat["owner"], beat["id"], 0))
                    acked.append((env.cycle + 30, beat["sched"]))

    async def answer(wr, status=0, respond=True, delay=6):
        await env.cycles(delay)
        if respond:
            await env.respond(wr["tag"], wr["length"])
        await env.complete(wr["tag"], status=status)
        completed.append((env.cycle, wr))

    # Transport model: schedule 6 is answered at once, schedule 5 by the test
    async def transport():
        seen = 0
        while True:
            await RisingEdge(dut.clk)
            while seen < len(env.wrs):
                wr = env.wrs[seen]
                seen += 1
                if wr["peer"] == 10:
                    cocotb.start_soon(answer(wr, delay=4))

    cocotb.start_soon(mover())
    cocotb.start_soon(transport())

    def reads_of(peer):
        return [w for w in env.wrs if w["opcode"] == WR_READ and w["peer"] == peer]

    log.info("first piece answered and kept")
    await env.wait_for(lambda: len(reads_of(9)) >= 2, what="two pieces of schedule 5")
    await answer(reads_of(9)[0], delay=2)
    await env.wait_for(lambda: any(b["last"] and b["sched"] == 5 for b in env.rxd.items),
                       what="first response written")

    log.info("schedule 5 aborts with %d pieces issued of %d", len(reads_of(9)), len(pieces))
    env.aborting = 1 << 5
    await env.cycles(2)
    aborted_at = env.cycle
    issued_at_abort = len(reads_of(9))
    kept_before = sum(1 for b in env.rxd.items if b["sched"] == 5)

    # Answer the second piece with beats, and every later one with an error and none
    await answer(reads_of(9)[1], delay=3)
    await env.cycles(30)
    answered = 2
    while answered < len(reads_of(9)):
        await answer(reads_of(9)[answered], status=7, respond=False, delay=3)
        answered += 1
        await env.cycles(30)
    await env.wait_for(lambda: any(c["sched"] == 6 for c in env.cpl.items), limit=3000, what="GET of schedule 6")
    await env.cycles(100)

    # Completion handshakes of the pieces of schedule 5
    takes = []
    for cycle, wr in completed:
        if wr["peer"] == 9:
            takes.append(min(c for c, tag in env.cpl_takes if tag == wr["tag"] and c >= cycle - 1))
    last_event = max(max(takes), max(cycle for cycle, sched in acked if sched == 5))
    idle_from = min(c for c in busy if c > aborted_at and all(not busy[k] for k in busy if k >= c))
    issued = reads_of(9)
    log.info("%d pieces issued, %d of them after the abort; schedule 5 idle %d cycles after its last "
             "completion or acknowledgment", len(issued), len(issued) - issued_at_abort, idle_from - last_event)
    assert [(w["local"], w["remote"], w["length"]) for w in issued] == pieces[:len(issued)]
    assert len(issued) - issued_at_abort <= 1, "the GET kept splitting during its abort"
    assert len(issued) < len(pieces)
    assert sum(1 for b in env.rxd.items if b["sched"] == 5) == kept_before, \
        "beats of a response that began during the abort reached the mover"
    assert not any(c["sched"] == 5 for c in env.cpl.items), "the aborted GET completed"
    errors = [(s, e) for _, s, e in env.aborts]
    expected = [(5, ERR_TRANSPORT)] * (len(issued) - 2)
    assert errors == expected, f"error reports {errors}, expected {expected}"
    assert all(busy[c] for c in range(aborted_at, last_event)), "schedule 5 went idle with work left"
    assert idle_from - last_event < 20, "schedule 5 stayed busy after its last read and write"
    assert [c["vertex"] for c in env.cpl.items] == [42]
    assert [(w["local"], w["remote"], w["length"]) for w in reads_of(10)] == get_pieces(*other)

    log.info("a new GET of schedule 5 after the abort")
    env.aborting = 0
    await env.cycles(2)
    count = len(reads_of(9))
    env.rdma.queue.append({"desc": rdma_desc(5, 43, D.OPC_GET, 9, 3000, 0x6_0000, 0x99_0000)})
    for n in range(2):
        await env.wait_for(lambda: len(reads_of(9)) > count + n, what=f"piece {n} of the new GET")
        await answer(reads_of(9)[count + n], delay=2)
    await env.wait_for(lambda: len(env.cpl.items) == 2, limit=2000, what="completion of the new GET")
    assert (env.cpl.items[1]["sched"], env.cpl.items[1]["vertex"]) == (5, 43)
    await env.cycles(60)
    assert int(dut.xp_busy.value) == 0 and int(dut.xp_idle.value) == 1
    env.check_clean()
