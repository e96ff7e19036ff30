# =============================================================================
# test_small.py : small-message rate against a 100 Gb/s MAC
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles

from tb.env import CLOCK_PS, Env, full_size
from tb.system import PortProbe, wire_seconds

QPS = 16
RECORD_INTERVAL = 4          # cycles per ACK record the record port must sustain
MAC_BOUND = 0.95             # wire share above which the MAC sets the rate
RECORD_STALL_SHARE = 0.02    # stalled record cycles, as a share of the window, that count as a limit


def limiting_resource(counts, wire_share):
    """MAC, record port or issue, from what the ports showed over a window."""
    backed_up = counts["rec_stalled"] > RECORD_STALL_SHARE * counts["cycles"]
    mac_idle = counts["rec_stalled_tx_idle"] > RECORD_STALL_SHARE * counts["cycles"]
    if backed_up and (mac_idle or wire_share < MAC_BOUND):
        return "record port"
    if wire_share >= MAC_BOUND:
        return "MAC"
    return "issue"


async def feed(env, qpn, wqes):
    """Post as fast as the ring frees up, in batches of up to 16 per doorbell."""
    state = env.qps[qpn]
    size = state.config.ring_slots
    pending = list(wqes)
    while pending:
        free = size - (state.posted_slots - state.completed_slots)
        batch = 0
        while pending and pending[0].slots <= free and batch < 16:
            wqe = pending.pop(0)
            free -= wqe.slots
            await env.post(qpn, wqe, ring=False)
            batch += 1
        if batch:
            await env.doorbell(qpn)
        else:
            await ClockCycles(env.dut.clk, 16)


async def measure_phase(env, probe, kind, make_wqe, per_qp, figures):
    """Rings kept full on every QP, rate measured once the rings have filled."""
    first_frame = len(env.frame_log)
    feeders = [cocotb.start_soon(feed(env, qpn, [make_wqe() for _ in range(per_qp)])) for qpn in range(QPS)]
    for feeder in feeders:
        await feeder
    await env.wait_done(budget=1_000_000)

    frames = [entry for entry in env.frame_log[first_frame:] if entry[3] == 0x04]
    if len(frames) < 8 * QPS:
        env.checker.fault(f"{kind}: only {len(frames)} Send frames")
        return
    window = frames[len(frames) * 4 // 10:len(frames) * 9 // 10]
    start = window[0][0]
    end = window[-1][0]
    seconds = (end - start) * CLOCK_PS * 1e-12
    rate = (len(window) - 1) / seconds
    wire_share = wire_seconds(entry[5] for entry in window[:-1]) / seconds
    mac_rate = 1 / wire_seconds([window[0][5]])

    counts = probe.window(start, end)
    record_interval = counts["rec_offered"] / counts["rec_accepted"] if counts["rec_accepted"] else float("inf")
    resource = limiting_resource(counts, wire_share)
    figures[kind] = (rate, mac_rate, counts, resource)

    env.log.info(
        "%s: %.1f Mpkt/s over %d frames of %d bytes (MAC bound %.1f Mpkt/s, wire %.1f%% busy)",
        kind, rate / 1e6, len(window), window[0][5], mac_rate / 1e6, 100 * wire_share,
    )
    env.log.info(
        "%s: %d cycles, record port offered %d, accepted %d (one per %.2f offered cycles), stalled %d "
        "(%d with the MAC idle), MAC beats %d, backpressure %d, idle %d, completion writes %d with %d "
        "host stall cycles; limited by %s",
        kind, counts["cycles"], counts["rec_offered"], counts["rec_accepted"], record_interval,
        counts["rec_stalled"], counts["rec_stalled_tx_idle"], counts["tx_beats"], counts["tx_backpressure"],
        counts["tx_idle"], counts["writes"], counts["write_stalls"], resource,
    )
    if resource == "record port":
        env.checker.fault(
            f"{kind}: the record path limits the rate at {rate / 1e6:.1f} Mpkt/s against a MAC bound of "
            f"{mac_rate / 1e6:.1f}, {counts['rec_stalled']} record stall cycles in {counts['cycles']}, "
            f"{counts['rec_stalled_tx_idle']} of them with the MAC idle"
        )


async def ack_burst(env, probe, per_qp, figures):
    """ACK records held back by the peer and then offered back to back: the record port must take
    one every four cycles or faster."""
    env.peer.hold()
    first = env.request_frames
    for index in range(per_qp):
        for qpn in range(QPS):
            await env.post(qpn, env.send_wqe(0), ring=index == per_qp - 1)
    total = per_qp * QPS
    for _ in range(4000):
        if env.request_frames - first >= total:
            break
        await ClockCycles(env.dut.clk, 20)
    await ClockCycles(env.dut.clk, 200)
    accepted_before = env.records.accepted
    start = env.cycle()
    env.peer.release()
    while env.records.accepted - accepted_before < total and env.cycle() - start < 20 * total:
        await ClockCycles(env.dut.clk, 16)
    end = env.cycle()
    counts = probe.window(start, end)
    taken = env.records.accepted - accepted_before
    interval = counts["rec_offered"] / counts["rec_accepted"] if counts["rec_accepted"] else float("inf")
    figures["ACK burst"] = (taken, interval, counts)
    env.log.info(
        "ACK burst: %d records accepted, one every %.2f cycles while offered (%d offered cycles, %d stalled), "
        "target one every %d; %d completion writes with %d host stall cycles",
        taken, interval, counts["rec_offered"], counts["rec_stalled"], RECORD_INTERVAL, counts["writes"],
        counts["write_stalls"],
    )
    if taken < total:
        env.checker.fault(f"ACK burst: {taken} of {total} records accepted")
    if interval > RECORD_INTERVAL:
        env.checker.fault(f"ACK burst: one ACK record every {interval:.2f} cycles, the record port must take one "
                          f"every {RECORD_INTERVAL}")
    await env.wait_done(budget=100000)


@cocotb.test()
async def test_small_message_rate(dut):
    """Zero-length and 64-byte inline Sends on 16 QPs, every packet acknowledged, MAC at 100 Gb/s."""
    env = Env(dut, seed=1301, mac="100g", peer_delay=100, coalesce=1, stall_cycles=40000)
    await env.start()
    for qpn in range(QPS):
        await env.add_qp(qpn, pmtu=5, ring_log_size=6, cqn=qpn % 4)
    await env.mark_setup_done()
    probe = PortProbe(dut, env.cycle)
    probe.start()

    figures = {}
    zero_count = 320 if full_size() else 160
    await measure_phase(env, probe, "zero-length Send", lambda: env.send_wqe(0), zero_count, figures)
    inline_count = 160 if full_size() else 80
    await measure_phase(env, probe, "64-byte inline Send", lambda: env.send_wqe(64, inline=True), inline_count,
                        figures)
    await ack_burst(env, probe, 16, figures)
    probe.stop()

    for kind, figure in figures.items():
        if kind != "ACK burst":
            rate, mac_rate, counts, resource = figure
            env.log.info("%-20s %6.1f Mpkt/s  MAC bound %6.1f  record stall cycles %5d  limited by %s",
                         kind, rate / 1e6, mac_rate / 1e6, counts["rec_stalled"], resource)
    await env.finish("small_message_rate")
