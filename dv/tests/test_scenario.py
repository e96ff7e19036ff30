# =============================================================================
# test_scenario.py : NAK inside a long Write beside 200 streaming QPs
# =============================================================================

import statistics
from pathlib import Path

import cocotb

from tb import layouts as L
from tb.env import CLOCK_PS, Env, full_size
from tb.model import REQUEST_OPCODES, psn_add, psn_diff
from tb.system import requests_of, wire_restarts

TARGET = 1000
STREAMERS = 200


def shares(env, qpns, start, end):
    """Request frames and frame bytes of each QP whose first byte left between start and end."""
    packets = {qpn: 0 for qpn in qpns}
    frame_bytes = {qpn: 0 for qpn in qpns}
    for first, _, qpn, opcode, _, length in env.frame_log:
        if start <= first < end and qpn in packets and opcode in REQUEST_OPCODES:
            packets[qpn] += 1
            frame_bytes[qpn] += length
    return packets, frame_bytes


def jain(values):
    values = list(values)
    total = sum(values)
    squares = sum(v * v for v in values)
    return total * total / (len(values) * squares) if squares else 1.0


@cocotb.test()
async def test_nak_in_long_write(dut):
    """A sequence error NAK halfway through a long Write on one QP while 200 other QPs stream
    Writes and Sends, MAC at 100 Gb/s."""
    full = full_size()
    env = Env(dut, seed=1401, mac="100g", peer_delay=200, stall_cycles=60000)
    await env.start(enable=False)

    # QPs
    pmtu = 5 if full else 3
    mtu = L.MTU_BYTES[pmtu]
    write_length = (1 << 20) if full else (128 << 10)
    per_streamer = 6 if full else 3
    streamers = sorted(env.rng.sample([q for q in range(L.NUM_QP) if q != TARGET], STREAMERS))
    await env.add_qp(TARGET, pmtu=pmtu, weight=16, ring_log_size=5, cqn=TARGET % 8)
    for qpn in streamers:
        await env.add_qp(qpn, pmtu=pmtu, ring_log_size=4, cqn=qpn % 8)
    await env.mark_setup_done()

    # the target's Write, its packet in the middle lost on the way to the peer
    write_psn = psn_add(env.qps[TARGET].config.psn, 1)
    packets = write_length // mtu
    lost = psn_add(write_psn, packets // 2 - 3)
    env.peer.faults.drop_requests.add((TARGET, lost))
    await env.post(TARGET, env.send_wqe(100, inline=True), ring=False)
    write = env.write_wqe(write_length, pieces=8, offset=37)
    await env.post(TARGET, write, ring=False)
    await env.post(TARGET, env.send_wqe(700, pieces=2), ring=False)

    # streaming QPs
    for qpn in streamers:
        for index in range(per_streamer):
            length = env.rng.randrange(1, 2 * mtu if full else 3 * mtu)
            offset = env.rng.randrange(64)
            if index % 2:
                wqe = env.send_wqe(env.rng.randrange(0, 2 * mtu), pieces=env.rng.randrange(1, 3), offset=offset)
            else:
                wqe = env.write_wqe(length, pieces=env.rng.randrange(1, 3), offset=offset)
            await env.post(qpn, wqe, ring=False)
    await env.doorbell(TARGET)
    for qpn in streamers:
        await env.doorbell(qpn)
    await env.write(L.REG_CTRL, 1)
    await env.wait_done(budget=4_000_000 if full else 1_000_000)

    # invariant 1: one restart, exactly at the lost PSN
    restarts = wire_restarts(env, TARGET)
    if len(restarts) != 1 or restarts[0][1] != lost:
        env.checker.fault(f"QP {TARGET}: wire restarts {[(hex(a), hex(b)) for a, b in restarts]}, "
                          f"expected one at 0x{lost:06x}")
    for qpn in streamers:
        if wire_restarts(env, qpn):
            env.checker.fault(f"QP {qpn} restarted although nothing of it was lost")

    # invariant 3 for the resent part: each Write packet against host memory at its own offset
    data = env.payload_of(write)
    seen_packets = 0
    for packet in requests_of(env, TARGET):
        index = psn_diff(packet.psn, write_psn)
        if index >= packets:
            continue
        seen_packets += 1
        if packet.payload != data[mtu * index:mtu * (index + 1)]:
            env.checker.fault(f"QP {TARGET}: Write packet {index} (PSN 0x{packet.psn:06x}) payload differs")
    model = env.model.qps[TARGET]
    discarded = sum(count for _, count in model.restarts)
    env.log.info("QP %d: %d Write packets sent for %d, restart at 0x%06x discarded %d PSNs",
                 TARGET, seen_packets, packets, lost, discarded)
    if seen_packets != packets + discarded:
        env.checker.fault(f"QP {TARGET}: {seen_packets} Write packets, expected {packets} plus {discarded} resent")

    # counters
    naks = await env.read(L.REG_CNT_NAK_SEQ)
    retx = await env.read(L.REG_CNT_RETX)
    if naks != 1 or retx != discarded:
        env.checker.fault(f"CNT_NAK_SEQ {naks} and CNT_RETX {retx}, expected 1 and {discarded}")

    # invariant 2: every WQE completed exactly once and in order (the scoreboard checks order)
    for qpn, state in env.qps.items():
        if state.completed != state.posted:
            env.checker.fault(f"QP {qpn}: {state.completed} completions for {state.posted} WQEs")

    # the rest keep sending while the target recovers
    lost_frames = [entry for entry in env.frame_log if entry[2] == TARGET and entry[4] == lost]
    if len(lost_frames) == 2:
        first_send, resend = lost_frames[0][0], lost_frames[1][0]
        others = sum(1 for entry in env.frame_log if first_send < entry[0] < resend and entry[2] != TARGET)
        streaming = {entry[2] for entry in env.frame_log if first_send < entry[0] < resend and entry[2] != TARGET}
        env.log.info("between the loss and the resend (%d cycles): %d frames of %d other QPs",
                     resend - first_send, others, len(streaming))
        last_other = max(entry[0] for entry in env.frame_log if entry[2] != TARGET)
        if resend < last_other and not others:
            env.checker.fault("no other QP sent while the target recovered")
    else:
        env.checker.fault(f"PSN 0x{lost:06x} of QP {TARGET} left {len(lost_frames)} times, expected twice")

    # throughput shares over the target's active period
    target_frames = [entry for entry in env.frame_log if entry[2] == TARGET]
    start = target_frames[0][0]
    end = target_frames[-1][1]
    counts, frame_bytes = shares(env, streamers + [TARGET], start, end)
    seconds = (end - start) * CLOCK_PS * 1e-12
    total = sum(frame_bytes.values())
    spans = {}
    for qpn in streamers:
        own = [entry for entry in env.frame_log if entry[2] == qpn]
        span = (own[-1][1] - own[0][0] + 1) * CLOCK_PS * 1e-12
        spans[qpn] = sum(entry[5] for entry in own) * 8 / span / 1e9
    share = {qpn: frame_bytes[qpn] / total for qpn in streamers}
    loss_cycle = lost_frames[0][0] if lost_frames else end
    after_loss = {entry[2] for entry in env.frame_log if entry[0] > loss_cycle and entry[2] != TARGET}
    env.log.info(
        "target active for %d cycles: %.2f Gb/s in all, target %.2f Gb/s (%d packets), "
        "%d other QPs still sending after the loss",
        end - start, total * 8 / seconds / 1e9, frame_bytes[TARGET] * 8 / seconds / 1e9, counts[TARGET],
        len(after_loss),
    )
    env.log.info(
        "other QPs: share of the frame bytes min %.3f%%, median %.3f%%, max %.3f%% (fair %.3f%%), "
        "rate over their own span min %.2f, median %.2f, max %.2f Gb/s, Jain %.3f",
        100 * min(share.values()), 100 * statistics.median(share.values()), 100 * max(share.values()),
        100 / (len(streamers) + 1), min(spans.values()), statistics.median(spans.values()), max(spans.values()),
        jain(frame_bytes[q] for q in streamers),
    )
    lines = [f"{'qpn':>5} {'packets':>8} {'bytes':>8} {'share':>8} {'Gb/s':>8}"]
    for qpn in streamers:
        lines.append(f"{qpn:>5} {counts[qpn]:>8} {frame_bytes[qpn]:>8} {100 * share[qpn]:>7.3f}% {spans[qpn]:>8.2f}")
    Path("scenario_shares.txt").write_text("\n".join(lines) + "\n")
    for row in range(0, len(streamers), 10):
        env.log.info("share %%: %s", "  ".join(f"{qpn}:{100 * share[qpn]:.2f}" for qpn in streamers[row:row + 10]))
    if not after_loss:
        env.checker.fault("the loss came after every other QP had finished, so nothing streamed beside it")
    await env.finish("scenario")
