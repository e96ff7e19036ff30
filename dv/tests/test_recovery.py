# =============================================================================
# test_recovery.py : sequence error NAK and go-back-N retransmission
# =============================================================================

import random

import cocotb
from cocotb.triggers import ClockCycles, Event

from tb import layouts as L
from tb.env import Env
from tb.host import ReadTiming
from tb.layouts import Record
from tb.model import OP_READ_REQUEST, packet_count, psn_add, psn_diff
from tb.system import LossyLink, requests_of, wire_restarts

REG_CNT_RETX    = 0x0118
REG_CNT_NAK_SEQ = 0x0124

PSN_TOP = 1 << 24

# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------


async def check_recovery(env):
    """Every accepted rewind was answered by a restart at its PSN, and the counters agree with the model."""
    discarded = 0
    raced = []
    for qpn, qp in env.model.qps.items():
        if qp.rewind_psn is not None and qp.state == L.QPS_RTS:
            env.checker.fault(f"QP {qpn}: rewind to 0x{qp.rewind_psn:06x} accepted, no request restarted there")
        restarted = [psn for psn, _ in qp.restarts]
        rewound = [psn for psn, _ in qp.rewinds][:len(restarted) if qp.state != L.QPS_RTS else None]
        if restarted != rewound:
            env.checker.fault(
                f"QP {qpn}: rewinds to {[hex(p) for p in rewound]}, restarts at {[hex(p) for p in restarted]}"
            )
        discarded += sum(count for _, count in qp.restarts)

        # A NAK accepted before a MODIFY to ERROR of its QP may act before the error move, and
        # then its rewind counts in CNT_RETX though nothing is sent again, or after it, and then
        # it is dropped for the QP's state and counts neither as a NAK nor in CNT_RETX.
        if qp.rewind_psn is not None and qp.state != L.QPS_RTS:
            raced.append((int(qp.rewind_kind in ("seq", "implied")), psn_diff(qp.next_psn, qp.rewind_psn)))
            env.log.info("QP %d: rewind to 0x%06x still pending at its error move", qpn, qp.rewind_psn)
        for psn, count in qp.restarts:
            env.log.info("QP %d restarted at 0x%06x, %d PSNs discarded", qpn, psn, count)
    naks = env.model.counts["nak_seq"]
    allowed = {(naks, discarded)}
    for nak, count in raced:
        allowed = {(seen_naks, retx + count) for seen_naks, retx in allowed} | \
                  {(seen_naks - nak, retx) for seen_naks, retx in allowed}
    seen = (await env.read(REG_CNT_NAK_SEQ), await env.read(REG_CNT_RETX))
    if raced:
        env.log.info("CNT_NAK_SEQ and CNT_RETX read %d and %d, either of %s allowed", *seen, sorted(allowed))
    if seen not in allowed:
        wanted = " or ".join(f"{a} and {b}" for a, b in sorted(allowed))
        env.checker.fault(f"CNT_NAK_SEQ and CNT_RETX read {seen[0]} and {seen[1]}, expected {wanted}")
    return naks, discarded


async def wait_quiet(env, cycles=600, budget=40000):
    await env.wait_quiet(cycles, budget)


async def inject_nak(env, qpn, psn):
    record = Record(L.REC_ACK, qpn=qpn, psn=psn, syndrome=L.SYN_NAK_SEQ, msn=env.peer.qps[qpn].msn)
    await env.accepted(env.records.send(record))


# -----------------------------------------------------------------------------
# Directed cases
# -----------------------------------------------------------------------------


@cocotb.test()
async def test_nak_in_write(dut):
    """A 16 KB Write at MTU 256 loses packet 20 while eight other QPs stream 4 KB Writes."""
    env = Env(dut, seed=901)
    await env.start()
    target = 100
    streamers = range(200, 208)
    await env.add_qp(target, pmtu=1, ring_log_size=5)
    for qpn in streamers:
        await env.add_qp(qpn, pmtu=1, ring_log_size=6)
    await env.mark_setup_done()

    first = env.qps[target].config.psn
    write_psn = psn_add(first, 1)
    lost = psn_add(write_psn, 20)
    env.peer.faults.drop_requests.add((target, lost))

    for qpn in streamers:
        for _ in range(4):
            await env.post(qpn, env.write_wqe(4096, pieces=2, offset=env.rng.randrange(64)), ring=False)
    await env.post(target, env.send_wqe(100), ring=False)
    write = env.write_wqe(16384, pieces=4, offset=13)
    await env.post(target, write, ring=False)
    await env.post(target, env.send_wqe(300, pieces=2), ring=False)
    for qpn in list(streamers)[:4]:
        await env.doorbell(qpn)
    await env.doorbell(target)
    for qpn in list(streamers)[4:]:
        await env.doorbell(qpn)
    await env.wait_done(budget=300000)

    # wire PSNs run on past the loss, then restart exactly at it
    restarts = wire_restarts(env, target)
    if len(restarts) != 1 or restarts[0][1] != lost:
        env.checker.fault(f"QP {target}: wire restarts {[(hex(a), hex(b)) for a, b in restarts]}, "
                          f"expected one at 0x{lost:06x}")
    for qpn in streamers:
        if wire_restarts(env, qpn):
            env.checker.fault(f"QP {qpn} restarted although nothing was lost: {wire_restarts(env, qpn)}")

    # retransmitted payload against host memory at the packet's own offset
    data = env.payload_of(write)
    write_packets = 0
    for packet in requests_of(env, target):
        index = psn_diff(packet.psn, write_psn)
        if index >= 64:
            continue
        if packet.payload != data[256 * index:256 * (index + 1)]:
            env.checker.fault(f"QP {target}: Write packet {index} (PSN 0x{packet.psn:06x}) payload differs")
        write_packets += 1
    env.log.info("QP %d sent %d Write packets for 64, %d of them after the NAK was accepted",
                 target, write_packets, env.model.qps[target].sent_after_nak)

    naks, discarded = await check_recovery(env)
    if naks != 1:
        env.checker.fault(f"{naks} NAKs accepted, expected exactly one")
    if restarts:
        wire_discarded = psn_diff(psn_add(restarts[0][0], 1), lost)
        if discarded != wire_discarded:
            env.checker.fault(f"the model discarded {discarded} PSNs, the wire ran {wire_discarded} past the loss")
    await env.finish("nak_in_write")


@cocotb.test()
async def test_nak_in_read(dut):
    """NAKs inside the response range of a Read and of a Read split in two requests."""
    env = Env(dut, seed=902)
    await env.start()
    await env.add_qp(30, pmtu=1)
    await env.add_qp(31, pmtu=1)
    await env.mark_setup_done()

    # QP 30: a Write of three packets, then a Read of ten responses NAKed at its fifth
    first = env.qps[30].config.psn
    read_psn = psn_add(first, 3)
    short_nak = psn_add(read_psn, 4)
    short = env.read_wqe(10 * 256 - 40)

    # QP 31: a Read of 300 responses, sent as 256 and 44, NAKed at response 100
    long_psn = env.qps[31].config.psn
    long_nak = psn_add(long_psn, 100)
    long = env.read_wqe(300 * 256)

    # the responses from the NAKed PSN on are lost on their first answer only
    for index in range(4, 10):
        env.peer.faults.drop_read_rsp.add((30, psn_add(read_psn, index)))
    for index in range(100, 300):
        env.peer.faults.drop_read_rsp.add((31, psn_add(long_psn, index)))

    await env.post(30, env.write_wqe(600))
    await env.post(30, short)
    await env.post(31, long)
    for _ in range(400):
        if env.model.qps[30].sent_packets >= 4 and env.model.qps[31].sent_packets >= 2:
            break
        await ClockCycles(dut.clk, 50)
    await wait_quiet(env)
    if env.qps[30].completed != 1 or env.qps[31].completed != 0:
        env.checker.fault(f"before the NAKs {env.qps[30].completed} and {env.qps[31].completed} completions, "
                          "expected the Write only")

    env.peer.faults.drop_read_rsp.clear()
    await inject_nak(env, 30, short_nak)
    await inject_nak(env, 31, long_nak)
    await env.wait_done(budget=100000)

    # the PSN runs on after the reissued Read
    await env.post(30, env.send_wqe(50))
    await env.wait_done(budget=20000)

    # reissued requests carry the address and length moved by the same offset
    cases = [
        (30, short, read_psn, short_nak, [read_psn, short_nak]),
        (31, long, long_psn, long_nak, [long_psn, psn_add(long_psn, 256), long_nak]),
    ]
    for qpn, wqe, start, nak_psn, wanted in cases:
        reads = [p for p in requests_of(env, qpn) if p.opcode == OP_READ_REQUEST]
        psns = [p.psn for p in reads]
        if psns != wanted:
            env.checker.fault(f"QP {qpn}: Read requests at {[hex(p) for p in psns]}, expected {[hex(p) for p in wanted]}")
            continue
        offset = 256 * psn_diff(nak_psn, start)
        reissued = reads[-1]
        expected = (wqe.remote_addr + offset, wqe.rkey, wqe.length - offset)
        if reissued.reth != expected:
            env.checker.fault(f"QP {qpn}: reissued RETH {reissued.reth}, expected {expected}")
        responses = packet_count(reissued.reth[2], 256)
        env.log.info("QP %d reissued its Read at 0x%06x for %d responses", qpn, nak_psn, responses)
    sends = [p for p in requests_of(env, 30) if p.opcode == 0x04]
    if not sends or sends[-1].psn != psn_add(read_psn, 10):
        env.checker.fault(f"QP 30: Send after the Read at {[hex(p.psn) for p in sends]}, "
                          f"expected 0x{psn_add(read_psn, 10):06x}")

    await check_recovery(env)
    await env.finish("nak_in_read")


@cocotb.test()
async def test_nak_psn_wrap(dut):
    """Rewinds that cross 2^24: a NAK before the wrap, one after it, and a Read whose responses wrap."""
    env = Env(dut, seed=903)
    await env.start()
    await env.add_qp(40, pmtu=1, psn=PSN_TOP - 10)
    await env.add_qp(41, pmtu=1, psn=PSN_TOP - 6)
    await env.add_qp(42, pmtu=1, psn=PSN_TOP - 3)
    await env.mark_setup_done()

    # 40: Write PSNs 0xFFFFF6..0x000009, lost 0xFFFFFD
    # 41: Send PSNs 0xFFFFFA..0x000005, lost 0x000002
    # 42: Read PSNs 0xFFFFFD..0x000002 lost as a request, then a Write at 0x000003
    drops = {40: PSN_TOP - 3, 41: 2, 42: PSN_TOP - 3}
    for qpn, psn in drops.items():
        env.peer.faults.drop_requests.add((qpn, psn))
    await env.post(40, env.write_wqe(20 * 256 - 5, pieces=3))
    await env.post(41, env.send_wqe(12 * 256 - 7, pieces=2))
    await env.post(42, env.read_wqe(6 * 256))
    await env.post(42, env.write_wqe(2 * 256))
    await env.wait_done(budget=100000)

    for qpn in (40, 41):
        restarts = wire_restarts(env, qpn)
        if [after for _, after in restarts] != [drops[qpn]]:
            env.checker.fault(f"QP {qpn}: wire restarts {[(hex(a), hex(b)) for a, b in restarts]}, "
                              f"expected one at 0x{drops[qpn]:06x}")
    reads = [p.psn for p in requests_of(env, 42) if p.opcode == OP_READ_REQUEST]
    if reads != [PSN_TOP - 3, PSN_TOP - 3]:
        env.checker.fault(f"QP 42: Read requests at {[hex(p) for p in reads]}, expected 0xfffffd twice")

    await check_recovery(env)
    await env.finish("nak_psn_wrap")


@cocotb.test()
async def test_nak_zero_length(dut):
    """Zero-length Sends and Writes lost and sent again as one ONLY packet each."""
    env = Env(dut, seed=904)
    await env.start()
    await env.add_qp(50, pmtu=2)
    await env.add_qp(51, pmtu=2)
    await env.mark_setup_done()

    lost = {50: env.qps[50].config.psn, 51: psn_add(env.qps[51].config.psn, 1)}
    for qpn, psn in lost.items():
        env.peer.faults.drop_requests.add((qpn, psn))
    await env.post(50, env.send_wqe(0), ring=False)
    await env.post(50, env.send_wqe(0), ring=False)
    await env.post(50, env.write_wqe(0), ring=False)
    await env.post(50, env.send_wqe(8, inline=True))
    await env.post(51, env.send_wqe(16), ring=False)
    await env.post(51, env.write_wqe(0), ring=False)
    await env.post(51, env.send_wqe(0))
    await env.wait_done(budget=30000)

    for qpn, psn in lost.items():
        restarts = wire_restarts(env, qpn)
        if [after for _, after in restarts] != [psn]:
            env.checker.fault(f"QP {qpn}: wire restarts {[(hex(a), hex(b)) for a, b in restarts]}, "
                              f"expected one at 0x{psn:06x}")
        copies = [p for p in requests_of(env, qpn) if p.psn == psn]
        if len(copies) != 2 or any(p.payload or p.opcode not in (0x04, 0x0A) for p in copies):
            env.checker.fault(f"QP {qpn}: PSN 0x{psn:06x} sent as {[p.describe() for p in copies]}")

    await check_recovery(env)
    await env.finish("nak_zero_length")


@cocotb.test()
async def test_nak_sge_boundaries(dut):
    """Rewinds that land exactly on an SGE end followed by empty SGEs, and inside a later SGE."""
    env = Env(dut, seed=905)
    await env.start()
    await env.add_qp(60, pmtu=1)
    await env.add_qp(61, pmtu=1)
    await env.mark_setup_done()

    # SGE lengths 256, 0, 0, 300, 0, 500, 992: packet 1 starts on SGE 3, packet 3 inside SGE 5
    lengths = [256, 0, 0, 300, 0, 500, 992]
    lost = {60: 1, 61: 3}
    for qpn, index in lost.items():
        sges = [env.buffer(length, offset=env.rng.randrange(1, 64)) for length in lengths]
        env.peer.faults.drop_requests.add((qpn, psn_add(env.qps[qpn].config.psn, index)))
        await env.post(qpn, env.write_wqe(sum(lengths), sges=sges))
        await env.post(qpn, env.send_wqe(40, inline=True))
    await env.wait_done(budget=40000)

    for qpn, index in lost.items():
        psn = psn_add(env.qps[qpn].config.psn, index)
        restarts = wire_restarts(env, qpn)
        if [after for _, after in restarts] != [psn]:
            env.checker.fault(f"QP {qpn}: wire restarts {[(hex(a), hex(b)) for a, b in restarts]}, "
                              f"expected one at 0x{psn:06x}")

    await check_recovery(env)
    await env.finish("nak_sge_boundaries")


@cocotb.test()
async def test_nak_ring_wrap(dut):
    """Rewinds into WQEs that straddle the end of a 16-slot ring, with the ring reused meanwhile."""
    env = Env(dut, seed=906)
    await env.start()
    await env.add_qp(70, pmtu=1, ring_log_size=4, wqe_idx=0xFFF3)
    await env.mark_setup_done()

    # two-slot Writes of four packets from ring index 0xFFF3 on, the seventh (packets 24 to 27)
    # at index 0xFFFF across the ring end and the index wrap
    first = env.qps[70].config.psn
    for index in (5, 25, 41):
        env.peer.faults.drop_requests.add((70, psn_add(first, index)))
    for _ in range(12):
        await env.post(70, env.write_wqe(4 * 256 - 9, pieces=4, offset=env.rng.randrange(64)))
    await env.wait_done(budget=80000)

    await check_recovery(env)
    await env.finish("nak_ring_wrap")


@cocotb.test()
async def test_repeated_naks(dut):
    """Three losses inside one 30-packet Write and two in the Send after it, each answered by
    its own NAK while the retransmissions of the earlier ones are still running."""
    env = Env(dut, seed=907)
    await env.start()
    qpn = 75
    await env.add_qp(qpn, pmtu=1)
    await env.add_qp(76, pmtu=1)
    await env.mark_setup_done()
    base = env.qps[qpn].config.psn
    lost = [psn_add(base, k) for k in (3, 4, 17, 29, 31)]
    losses = set(lost)
    deliver = env.peer.receive

    def receive(number, packet):
        if number == qpn and packet.psn in losses and packet.psn == env.peer.qps[number].epsn:
            losses.discard(packet.psn)
            return
        deliver(number, packet)

    env.peer.receive = receive
    await env.post(qpn, env.write_wqe(30 * 256 - 3, pieces=5), ring=False)
    await env.post(qpn, env.send_wqe(3 * 256, pieces=2), ring=False)
    await env.post(qpn, env.send_wqe(10))
    for _ in range(6):
        await env.post(76, env.write_wqe(2500, pieces=2))
    await env.wait_done(budget=100000)

    restarts = [psn for psn, _ in env.model.qps[qpn].restarts]
    if restarts != lost:
        env.checker.fault(f"restarts at {[hex(p) for p in restarts]}, expected {[hex(p) for p in lost]}")
    await check_recovery(env)
    await env.finish("repeated_naks")


@cocotb.test()
async def test_duplicate_stale_acks(dut):
    """A duplicate ACK, a stale ACK and an ACK after completion lie outside the window and are
    dropped and counted. Only in-window ACKs complete the Write."""
    env = Env(dut, seed=908)
    await env.start()
    qpn = 77
    await env.add_qp(qpn, pmtu=1)
    await env.mark_setup_done()
    env.peer.faults.dead.add(qpn)
    base = env.qps[qpn].config.psn
    await env.post(qpn, env.write_wqe(8 * 256))
    await env.wait_for(lambda: env.model.qps[qpn].sent_packets >= 8, "eight packets")

    await env.send_record(qpn, psn_add(base, 3))
    await env.send_record(qpn, psn_add(base, 3))
    await env.send_record(qpn, psn_add(base, 1))
    await ClockCycles(dut.clk, 500)
    if env.qps[qpn].completed:
        env.checker.fault("the Write completed before its last PSN was acknowledged")
    await env.send_record(qpn, psn_add(base, 7))
    await env.wait_done(budget=20000)
    await env.send_record(qpn, psn_add(base, 7))
    await env.send_record(qpn, psn_add(base, 0x800000))
    await ClockCycles(dut.clk, 500)

    seen = await env.check_counters(["ack_drop_window", "nak_seq"])
    if seen.get("ack_drop_window") != 4:
        env.checker.fault(f"CNT_ACK_DROP_WINDOW reads {seen.get('ack_drop_window')}, expected 4")
    await env.finish("duplicate_stale_acks")


@cocotb.test()
async def test_doorbell_race_refetch(dut):
    """A NAK rewinds a QP across the end of its 16-slot ring, and a doorbell that wraps the ring
    again is written in the cycle after the NAK is accepted, while the rewound WQEs are fetched."""
    env = Env(dut, seed=909)
    await env.start()
    qpn = 78
    await env.add_qp(qpn, pmtu=1, ring_log_size=4, wqe_idx=0xFFF6)
    await env.mark_setup_done()
    base = env.qps[qpn].config.psn
    lost = psn_add(base, 2 * 5 + 1)
    env.peer.faults.drop_requests.add((qpn, lost))

    accepted = Event()

    def on_record(pending):
        if pending.record.qpn == qpn and pending.record.syndrome == L.SYN_NAK_SEQ:
            accepted.set()

    env.records.listeners.append(on_record)
    for _ in range(7):
        await env.post(qpn, env.send_wqe(2 * 256 - 7, pieces=3))
    await accepted.wait()
    for _ in range(10):
        await env.post(qpn, env.send_wqe(env.rng.randrange(1, 300)), ring=False)
        await env.doorbell(qpn)
    await env.wait_done(budget=80000)

    restarts = [psn for psn, _ in env.model.qps[qpn].restarts]
    if restarts != [lost]:
        env.checker.fault(f"restarts at {[hex(p) for p in restarts]}, expected one at 0x{lost:06x}")
    await check_recovery(env)
    await env.finish("doorbell_race_refetch")


@cocotb.test()
async def test_nak_beside_releases(dut):
    """NAKs on a QP of one-packet Sends while eight other QPs also end a WQE with every packet, so
    each flush meets other QPs' releases on the way to the prefetch unit (protocol models, hold
    released after the flush)."""
    env = Env(dut, seed=910, peer_delay=30)
    await env.start()
    target = 90
    others = range(91, 99)
    for qpn in [target, *others]:
        await env.add_qp(qpn, pmtu=1, ring_log_size=5)
    await env.mark_setup_done()
    base = env.qps[target].config.psn
    lost = [psn_add(base, k) for k in (4, 9, 15)]
    losses = set(lost)
    deliver = env.peer.receive

    def receive(number, packet):
        if number == target and packet.psn in losses and packet.psn == env.peer.qps[number].epsn:
            losses.discard(packet.psn)
            return
        deliver(number, packet)

    env.peer.receive = receive
    for _ in range(24):
        for qpn in [target, *others]:
            await env.post(qpn, env.send_wqe(env.rng.randrange(1, 33), inline=True), ring=False)
    for qpn in [target, *others]:
        await env.doorbell(qpn)
    await env.wait_done(budget=100000)

    restarts = [psn for psn, _ in env.model.qps[target].restarts]
    if restarts != lost:
        env.checker.fault(f"restarts at {[hex(p) for p in restarts]}, expected {[hex(p) for p in lost]}")
    await check_recovery(env)
    await env.finish("nak_beside_releases")


# -----------------------------------------------------------------------------
# Random loss
# -----------------------------------------------------------------------------

SEEDS = [31, 32, 33]


def random_wqe(env, mtu):
    kind = env.rng.choices(["send", "write", "read", "inline"], weights=[4, 4, 2, 2])[0]
    length = env.rng.choice([0, env.rng.randrange(1, 64), env.rng.randrange(1, 3 * mtu + 2),
                             env.rng.randrange(1, 6000)])
    offset = env.rng.randrange(64)
    pieces = env.rng.randrange(1, 6)
    if kind == "inline":
        return env.send_wqe(min(length, L.MAX_INLINE), inline=True)
    if kind == "read":
        return env.read_wqe(length)
    if kind == "write":
        return env.write_wqe(length, pieces=pieces, offset=offset)
    return env.send_wqe(length, pieces=pieces, offset=offset)


@cocotb.test()
@cocotb.parametrize(seed=SEEDS)
async def test_random_loss(dut, seed):
    rng = random.Random(seed * 104729)
    timing = ReadTiming(
        latency=rng.randrange(10, 200),
        jitter=rng.randrange(0, 100),
        reorder=rng.choice(["random", "none", "reverse"]),
    )
    env = Env(
        dut,
        seed=seed,
        mac=rng.choice(["ready", "random"]),
        mac_pause=0.3,
        timing=timing,
        record_gap=rng.choice([0.0, 0.3]),
        peer_delay=rng.randrange(20, 300),
        coalesce=rng.choice([1, 4]),
    )
    await env.start()
    link = LossyLink(env, rate=0.04, rng=random.Random(seed))

    qpns = env.rng.sample(range(1024), 6)
    for qpn in qpns:
        await env.add_qp(qpn, pmtu=env.rng.randrange(1, 4), ring_log_size=6)
    await env.mark_setup_done()
    for qpn in qpns:
        mtu = env.qps[qpn].config.mtu
        for _ in range(14):
            await env.post(qpn, random_wqe(env, mtu), ring=False)
        await env.doorbell(qpn)
    await env.wait_done(budget=400000)

    env.log.info("seed %d: %d requests lost, %d request frames", seed, link.lost, env.request_frames)
    naks, _ = await check_recovery(env)
    if link.lost and not naks:
        env.checker.fault(f"{link.lost} requests lost and no NAK accepted")
    await env.finish(f"random_loss_{seed}")


RECOVERY_SEEDS = [41, 42, 43]
FATAL_SYNDROMES = [L.SYN_NAK_ACCESS, L.SYN_NAK_INVALID, L.SYN_NAK_OP]


@cocotb.test()
@cocotb.parametrize(seed=RECOVERY_SEEDS)
async def test_random_recovery(dut, seed):
    """Random traffic on eight QPs with request loss, RNR NAKs, a fatal NAK on one QP, a MODIFY to
    ERROR on another, a payload read error on a third and Read limits, on fixed seeds."""
    rng = random.Random(seed * 7321)
    timing = ReadTiming(
        latency=rng.randrange(10, 150),
        jitter=rng.randrange(0, 60),
        reorder=rng.choice(["random", "none", "reverse"]),
    )
    env = Env(
        dut,
        seed=seed,
        mac=rng.choice(["ready", "random"]),
        timing=timing,
        record_gap=rng.choice([0.0, 0.3]),
        peer_delay=rng.randrange(20, 200),
        coalesce=rng.choice([1, 4]),
    )
    await env.start()
    await env.set_tick_prescale(16)
    env.model.check_read_limit = True
    link = LossyLink(env, rate=0.03, rng=random.Random(seed))

    qpns = env.rng.sample(range(1024), 8)
    for qpn in qpns:
        await env.add_qp(qpn, pmtu=env.rng.randrange(1, 4), ring_log_size=6, max_rd=env.rng.choice([0, 2, 4]))
    await env.mark_setup_done()
    fatal, modified = qpns[0], qpns[1]
    for qpn in qpns[2:5]:
        base = env.qps[qpn].config.psn
        for _ in range(2):
            env.peer.faults.nak[(qpn, psn_add(base, env.rng.randrange(3, 40)))] = L.SYN_RNR | env.rng.randrange(1, 6)
    base = env.qps[fatal].config.psn
    env.peer.faults.nak[(fatal, psn_add(base, env.rng.randrange(3, 20)))] = env.rng.choice(FATAL_SYNDROMES)

    # the first WQE of one QP reads from a failing buffer, so no record of it can race the error
    failing = qpns[5]
    bad = env.buffer(400, offset=env.rng.randrange(64))
    index = await env.post(failing, env.send_wqe(400, sges=[bad]), ring=False)
    env.fail_payload(failing, index, bad, env.qps[failing].config.psn)

    for qpn in qpns:
        mtu = env.qps[qpn].config.mtu
        for _ in range(14):
            await env.post(qpn, random_wqe(env, mtu), ring=False)
        await env.doorbell(qpn)
    await env.wait_for(lambda: env.model.qps[modified].sent_packets >= 8, "traffic on the QP to modify",
                       budget=100000, poll=50)
    env.peer.hold()
    await env.wait_for(env.records.idle, "record port drained", budget=20000)
    await env.modify_qp(modified, L.QPS_ERROR)
    env.peer.release()
    for qpn in (fatal, modified):
        for _ in range(3):
            await env.post(qpn, random_wqe(env, env.qps[qpn].config.mtu))
    await env.wait_done(budget=600000)

    # packets of the failing QP checked in after the failed one never reach the wire
    image = await env.read_qp(failing)
    send_psn = (image >> 488) & 0xFFFFFF
    env.unsent_packets += psn_diff(send_psn, env.model.qps[failing].next_psn)

    env.log.info("seed %d: %d requests lost, %d request frames", seed, link.lost, env.request_frames)
    await check_recovery(env)
    await env.check_counters(["nak_rnr", "rnr_wait", "nak_access", "nak_invalid", "nak_op"])
    await env.check_error_log()
    await env.finish(f"random_recovery_{seed}")
