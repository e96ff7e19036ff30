# =============================================================================
# test_rules.py : WQE clamps, short SGE lists, CQ sizes and RSP_FREE
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles

from tb import layouts as L
from tb.env import Env
from tb.layouts import Record, Sge, Wqe

STALL_WAIT = 4000
SETTLE = 1000


def short_sge(env, length, reach, offset=0):
    """An SGE of the given length in a buffer that holds reach bytes, all readable."""
    room = env.buffer(reach, offset=offset)
    return Sge(room.addr, length, room.lkey)


# -----------------------------------------------------------------------------
# WQE clamps
# -----------------------------------------------------------------------------


@cocotb.test()
async def test_slot_count_clamp(dut):
    """A slot count of 0 is taken as 1 and one above 4 as 4, in a 16-slot ring that wraps."""
    env = Env(dut, seed=1001)
    await env.start()
    await env.add_qp(1, pmtu=1, ring_log_size=4, wqe_idx=11)
    await env.mark_setup_done()

    for _ in range(3):
        zero_sges = env.send_wqe(env.rng.randrange(2, 300), pieces=2)
        zero_sges.slot_byte = 0
        zero_inline = env.send_wqe(env.rng.randrange(0, 33), inline=True)
        zero_inline.slot_byte = 0
        many_sges = env.write_wqe(env.rng.randrange(14, 900), pieces=L.MAX_SGES)
        many_sges.slot_byte = 5
        full_inline = env.send_wqe(L.MAX_INLINE, inline=True)
        full_inline.slot_byte = 0xFF
        roomy = env.send_wqe(env.rng.randrange(3, 600), pieces=3)
        roomy.slot_byte = 9
        for wqe in (zero_sges, env.send_wqe(8, inline=True), zero_inline, many_sges, full_inline,
                    env.send_wqe(40, inline=True), roomy, env.write_wqe(100, pieces=1)):
            await env.post(1, wqe)
    await env.wait_done(budget=100000)
    await env.finish("slot_count_clamp")


@cocotb.test()
async def test_inline_clamp(dut):
    """An inline length above 224 is taken as 224, in the packet count, the payload and the RETH."""
    env = Env(dut, seed=1002)
    await env.start()
    await env.add_qp(2, pmtu=1, ring_log_size=6)
    await env.add_qp(3, pmtu=2, ring_log_size=6)
    await env.mark_setup_done()

    lengths = (223, 224, 225, 256, 257, 300, 0x10000, 0x7FFFFFFF, 0xFFFFFFFF)
    for length in lengths:
        send = Wqe(opcode=L.WQE_SEND, length=length, inline=env.rng.randbytes(L.MAX_INLINE))
        await env.post(2, send)
        write = Wqe(opcode=L.WQE_WRITE, length=length, inline=env.rng.randbytes(L.MAX_INLINE),
                    remote_addr=env.rng.randrange(1 << 64), rkey=env.rng.randrange(1 << 32))
        write.slot_byte = 6
        await env.post(3, write)
    await env.wait_done(budget=60000)
    await env.finish("inline_clamp")


# -----------------------------------------------------------------------------
# SGE lists shorter than the message
# -----------------------------------------------------------------------------


@cocotb.test()
async def test_short_sges(dut):
    """SGE lengths that add up to less than the message: the last SGE is read on past its end,
    across 512-byte and 4 KB boundaries."""
    env = Env(dut, seed=1003)
    await env.start()
    await env.add_qp(4, pmtu=2, ring_log_size=7)
    await env.add_qp(5, pmtu=5, ring_log_size=7)
    await env.mark_setup_done()

    # one SGE, read on from every kind of start
    for offset in (0, 1, 31, 511, 4000, 4095):
        length = env.rng.randrange(600, 5000)
        sge = short_sge(env, env.rng.randrange(1, 200), length, offset)
        await env.post(4, Wqe(opcode=L.WQE_SEND, length=length, sges=[sge]), ring=False)
    await env.doorbell(4)

    # several SGEs, the last one short, Sends and Writes
    for pieces in (2, 3, 7, L.MAX_SGES):
        length = env.rng.randrange(3000, 9000)
        sges = [env.buffer(env.rng.randrange(1, 200), offset=env.rng.randrange(64)) for _ in range(pieces - 1)]
        rest = length - sum(sge.length for sge in sges)
        sges.append(short_sge(env, env.rng.randrange(1, rest), rest, env.rng.randrange(4096)))
        await env.post(5, Wqe(opcode=L.WQE_SEND, length=length, sges=sges), ring=False)
        write = env.write_wqe(length, sges=list(sges))
        await env.post(5, write, ring=False)
    await env.doorbell(5)

    await env.wait_done(budget=200000)
    await env.finish("short_sges")


# -----------------------------------------------------------------------------
# Completion queue sizes
# -----------------------------------------------------------------------------


async def stall_and_release(env, cq, qpn, bystander, free):
    """Leave free entries in the CQ, post more messages than that and check that completion writing
    stops at the full CQ, for other CQs too, until CI is written."""
    dut = env.dut
    env.cqs[cq.cqn].manual_ci = True
    pi = await env.read(L.cq_register(cq.cqn, L.CQ_PI)) & 0xFFFF
    await env.write(L.cq_register(cq.cqn, L.CQ_CI), (pi - cq.size + free) & 0xFFFF)
    await env.write(L.REG_INT_STATUS, 1)

    state = env.qps[qpn]
    other = env.qps[bystander]
    done_before = state.completed
    for _ in range(free + 3):
        await env.post(qpn, env.send_wqe(env.rng.randrange(0, 40), inline=True))
    for _ in range(300):
        if state.completed - done_before >= free:
            break
        await ClockCycles(dut.clk, 20)
    other_before = other.completed
    await env.post(bystander, env.send_wqe(16, inline=True))
    await ClockCycles(dut.clk, STALL_WAIT)

    written = state.completed - done_before
    if written != free:
        env.checker.fault(f"CQ {cq.cqn} of {cq.size} entries with {free} free took {written} completions")
    if other.completed != other_before:
        env.checker.fault(f"QP {bystander} completed in another CQ while CQ {cq.cqn} was full")
    slot = (pi + free) % cq.size
    if any(env.host.read(cq.base + 32 * slot, 32)):
        env.checker.fault(f"CQ {cq.cqn} slot {slot} was written while the CQ was full")
    status = await env.read(L.REG_STATUS)
    if not status & 1:
        env.checker.fault(f"STATUS 0x{status:x} does not show CQ_STALL with CQ {cq.cqn} full")
    if not (await env.read(L.REG_INT_STATUS)) & 1:
        env.checker.fault(f"INT_STATUS does not show the CQ stall of CQ {cq.cqn}")

    # software catches up
    consumed = (pi + free) & 0xFFFF
    await env.write(L.cq_register(cq.cqn, L.CQ_CI), consumed)
    env.cqs[cq.cqn].ci_written = consumed
    env.cqs[cq.cqn].manual_ci = False
    await env.wait_done(budget=40000)
    status = await env.read(L.REG_STATUS)
    if status & 1:
        env.checker.fault(f"STATUS 0x{status:x} still shows CQ_STALL after CI was written")


@cocotb.test()
async def test_cq_sizes(dut):
    """CQs of 2^4 and 2^15 entries: CQEs at base + 32 * (PI mod size), full exactly at PI - CI = size,
    and the 2^4 CQ wrapping several times."""
    env = Env(dut, seed=1004)
    await env.start()
    small = await env.add_cq(4, log_size=4)
    large = await env.add_cq(15, log_size=15)
    await env.add_qp(6, pmtu=1, cqn=4, ring_log_size=6)
    await env.add_qp(7, pmtu=1, cqn=15, ring_log_size=6)
    await env.add_qp(8, pmtu=1, cqn=0, ring_log_size=6)
    await env.mark_setup_done()

    for cq, qpn in ((large, 7), (small, 6)):
        for _ in range(5):
            await env.post(qpn, env.send_wqe(env.rng.randrange(0, 300), pieces=2))
        await env.wait_done(budget=40000)
        await stall_and_release(env, cq, qpn, 8, 3)

    for index in range(40):
        await env.post((6, 7)[index % 2], env.send_wqe(env.rng.randrange(0, 64), inline=True))
    await env.wait_done(budget=100000)
    for cq in (small, large):
        state = env.cqs[cq.cqn]
        seen = await env.read(L.cq_register(cq.cqn, L.CQ_PI))
        if seen != state.ci | (state.phase << 16):
            env.checker.fault(f"CQ {cq.cqn} PI reads 0x{seen:x}, expected 0x{state.ci | (state.phase << 16):x}")
    await env.finish("cq_sizes")


# -----------------------------------------------------------------------------
# Build command count
# -----------------------------------------------------------------------------


@cocotb.test()
async def test_rsp_free_rule(dut):
    """With the MAC stalled, a source that keeps the RSP_FREE rule fills the response queue without
    ever waiting, ACK records still pass, and one build command more waits until the queue drains."""
    env = Env(dut, seed=1005)
    await env.start()
    await env.add_qp(1, pmtu=1)
    await env.add_qp(2, pmtu=3)
    await env.mark_setup_done()
    env.mac.model.pause = True

    # fill until RSP_FREE reads 0 twice, SETTLE cycles apart, so the stalled pipeline has stopped
    sent = 0
    zeros = 0
    while sent < 4 * L.RSP_QUEUE:
        free = await env.read(L.REG_RSP_FREE)
        if free > L.RSP_QUEUE:
            env.checker.fault(f"RSP_FREE reads {free}")
        if free == 0:
            zeros += 1
            if zeros == 2:
                break
            await ClockCycles(dut.clk, SETTLE)
            continue
        zeros = 0
        env.responder.credit = free
        commands = []
        for _ in range(free):
            qpn = env.rng.choice((1, 2))
            if env.rng.random() < 0.8:
                command = await env.responder.build_ack(qpn, env.rng.randrange(1 << 24), env.rng.randrange(1 << 24))
            else:
                source = env.buffer(700, offset=env.rng.randrange(64))
                command = await env.responder.build_read(qpn, env.rng.randrange(1 << 24), 1, source.addr, 700,
                                                         source.lkey)
            commands.append(command)
        sent += free
        for command in commands:
            await env.accepted(command.pending, budget=200)
    env.log.info("%d build commands sent by the rule before RSP_FREE read 0", sent)
    if sent >= 4 * L.RSP_QUEUE:
        env.checker.fault(f"RSP_FREE never reached 0 after {sent} build commands with the MAC stalled")

    # ACK records pass a full response queue
    for psn in range(8):
        pending = env.records.send(Record(L.REC_ACK, qpn=1, psn=psn, syndrome=L.SYN_ACK))
        await env.accepted(pending, budget=100)

    # a command beyond the rule waits
    env.responder.credit = 1
    extra = await env.responder.build_ack(2, 5, 6)
    await ClockCycles(dut.clk, 500)
    if extra.pending.accept_cycle is not None:
        env.checker.fault("a build command was accepted while RSP_FREE read 0")
    free = await env.read(L.REG_RSP_FREE)
    if free != 0:
        env.checker.fault(f"RSP_FREE reads {free} with the MAC still stalled")
    env.mac.model.pause = False
    await env.accepted(extra.pending, budget=20000)
    await env.wait_done(budget=100000)
    await env.finish("rsp_free_rule")
