# =============================================================================
# test_read_failures.py : payload read errors of request and response packets
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles

from tb import layouts as L
from tb.env import Env
from tb.layouts import Sge
from tb.model import psn_add

MTU_256 = 1

# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------


def check_statuses(env, qpn, wanted):
    seen = [(cqe.wqe_idx, cqe.status) for _, cqe in env.completion_cycles if cqe.qpn == qpn]
    if seen != wanted:
        env.checker.fault(f"QP {qpn}: completions {seen}, expected {wanted}")


def check_sent(env, qpn, wanted):
    sent = [psn for _, _, psn in env.requests(qpn)]
    if sent != wanted:
        env.checker.fault(f"QP {qpn} sent PSNs {[hex(p) for p in sent]}, expected {[hex(p) for p in wanted]}")


async def check_state(env, qpn, wanted):
    state = L.qpc_field(await env.read_qp(qpn), "state")
    if state != wanted:
        env.checker.fault(f"QP {qpn}: READ returns state {state}, expected {wanted}")


async def build_failing_read(env, qpn, length, failed, psn=0):
    """A BUILD_RD whose response packets numbered in failed read an error. Those packets are
    neither sent nor reported, and the others leave as usual."""
    mtu = env.qps[qpn].config.mtu
    source = env.buffer(length)
    for packet in failed:
        env.host.error_ranges.append((source.addr + packet * mtu, source.addr + min(length, (packet + 1) * mtu)))
    command = await env.responder.build_read(qpn, psn, 1, source.addr, length, source.lkey)
    command.packets = [packet for index, packet in enumerate(command.packets) if index not in failed]
    env.unsent_packets += len(failed)
    if not command.packets:
        env.responder.commands.remove(command)
        env.responder.outstanding -= 1
    return command


def slow_failures(env, cycles):
    """Failing payload reads answer after the given latency, the others as before. Returns the
    cycles at which failing reads were issued."""
    issued = []
    accept = env.host._check_ar

    def check(ar):
        burst = accept(ar)
        if burst is not None and burst.error:
            burst.ready_cycle = env.cycle() + cycles
            issued.append(env.cycle())
        return burst

    env.host._check_ar = check
    return issued


async def wait_error(env, qpn, what):
    await env.wait_for(lambda: env.model.qps[qpn].state == L.QPS_ERROR, what)


# -----------------------------------------------------------------------------
# Failed response packets
# -----------------------------------------------------------------------------


@cocotb.test()
async def test_response_failure_alone(dut):
    """Two four-packet Read responses of one QP, the last packet of the first failing its read.
    Only that packet is missing, and nothing is reported."""
    env = Env(dut, seed=2401)
    await env.start()
    qpn = 50
    await env.add_qp(qpn, pmtu=MTU_256)
    await env.mark_setup_done()

    first = await build_failing_read(env, qpn, 1000, {3}, psn=0x100)
    second = await build_failing_read(env, qpn, 1000, set(), psn=0x104)
    await env.wait_done(budget=20000)
    env.log.info("%d and %d response packets expected", len(first.packets), len(second.packets))

    index = await env.post(qpn, env.send_wqe(300, pieces=2))
    await env.wait_done(budget=20000)
    check_statuses(env, qpn, [(index, L.CST_SUCCESS)])
    await check_state(env, qpn, L.QPS_RTS)
    await env.check_error_log()
    await env.check_interrupts(L.INT_QP_ERROR)
    await env.finish("response_failure_alone")


@cocotb.test()
async def test_response_failure_then_write(dut):
    """A one-packet Read response fails its read after 400 cycles while a 200-byte Write of the
    same QP is posted. The Write is sent and completes, and the QP stays in RTS."""
    env = Env(dut, seed=2402)
    await env.start()
    qpn = 51
    await env.add_qp(qpn, pmtu=MTU_256)
    await env.mark_setup_done()
    issued = slow_failures(env, 400)

    command = await build_failing_read(env, qpn, 200, {0})
    await env.accepted(command.pending)
    write = await env.post(qpn, env.write_wqe(200))
    await env.wait_for(lambda: issued, "the failing read", budget=2000, poll=1)
    posted = env.cycle()
    await env.wait_done(budget=20000)
    check_statuses(env, qpn, [(write, L.CST_SUCCESS)])
    check_sent(env, qpn, [env.qps[qpn].config.psn])
    env.log.info("failing read issued in cycle %d, Write posted in cycle %d", issued[0], posted)
    await check_state(env, qpn, L.QPS_RTS)
    await env.check_error_log()
    await env.check_interrupts(L.INT_QP_ERROR)
    await env.finish("response_failure_then_write")


# -----------------------------------------------------------------------------
# Failed request packets
# -----------------------------------------------------------------------------


@cocotb.test()
async def test_request_failure_then_responses(dut):
    """The first payload read of a 300-byte Write fails after 400 cycles, and three Read responses
    of the same QP follow while it is outstanding. The QP moves to error and every response packet
    is sent."""
    env = Env(dut, seed=2403)
    await env.start()
    qpn = 52
    await env.add_qp(qpn, pmtu=MTU_256)
    await env.mark_setup_done()
    base = env.qps[qpn].config.psn

    issued = slow_failures(env, 400)

    env.peer.hold()
    bad = env.buffer(300)
    failed = await env.post(qpn, env.write_wqe(300, sges=[bad]), ring=False)
    env.fail_payload(qpn, failed, bad, base)
    env.unsent_packets += 1
    await env.doorbell(qpn)
    await env.wait_for(lambda: issued, "the failing read", budget=2000, poll=1)

    for count, length in enumerate((100, 600, 1000)):
        await build_failing_read(env, qpn, length, set(), psn=0x200 + 8 * count)
    await wait_error(env, qpn, "payload read error")
    await env.wait_done(budget=20000)
    check_statuses(env, qpn, [(failed, L.CST_LOCAL_ACCESS)])
    check_sent(env, qpn, [])
    await check_state(env, qpn, L.QPS_ERROR)
    await env.check_error_log()
    await env.check_interrupts(L.INT_QP_ERROR)

    env.peer.release()
    await env.wait_quiet()
    await env.finish("request_failure_then_responses")


@cocotb.test()
async def test_nothing_after_failed_request(dut):
    """The last packet of an eight-packet Write fails its read, with an inline Send, a Read and a
    zero-length Send behind it. No request packet leaves after the failed one, so the wire never
    skips a PSN, and every WQE completes once."""
    env = Env(dut, seed=2406)
    await env.start()
    qpn = 53
    await env.add_qp(qpn, pmtu=MTU_256)
    await env.mark_setup_done()
    base = env.qps[qpn].config.psn

    env.peer.hold()
    source = env.buffer(8 * 256)
    write = await env.post(qpn, env.write_wqe(8 * 256, sges=[source]), ring=False)
    env.fail_payload(qpn, write, Sge(source.addr + 7 * 256, 256, source.lkey), base)
    later = [
        await env.post(qpn, env.send_wqe(64, inline=True), ring=False),
        await env.post(qpn, env.read_wqe(600), ring=False),
        await env.post(qpn, env.send_wqe(0), ring=False),
    ]

    # the packets behind the failed one can be checked in before the QP is held, and each costs
    # its two context accesses although it never leaves
    env.unsent_packets += 1 + len(later)
    await env.doorbell(qpn)
    await wait_error(env, qpn, "payload read error")
    await env.wait_done(budget=20000)
    await ClockCycles(dut.clk, 1000)

    check_statuses(env, qpn, [(write, L.CST_LOCAL_ACCESS)] + [(index, L.CST_FLUSHED) for index in later])
    check_sent(env, qpn, [psn_add(base, k) for k in range(7)])
    await check_state(env, qpn, L.QPS_ERROR)
    await env.check_error_log()
    await env.check_interrupts(L.INT_QP_ERROR)

    env.peer.release()
    await env.wait_quiet()
    await env.check_counters(["ack_drop_state"])
    await env.finish("nothing_after_failed_request")
