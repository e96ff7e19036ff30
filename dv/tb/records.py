# =============================================================================
# records.py : record stream arrangements for back-to-back tests
# =============================================================================

from dataclasses import replace

import cocotb
from cocotb.triggers import ClockCycles

from . import layouts as L
from .model import REQUEST_OPCODES, psn_add, psn_diff

BUILD_STREAM = "build"

# -----------------------------------------------------------------------------
# Arrangements
# -----------------------------------------------------------------------------


def stream_of(record):
    """Records of one stream keep their order: one stream per QP, and one for all build commands."""
    if record.rtype in (L.REC_ACK, L.REC_READ_RSP):
        return record.qpn
    return BUILD_STREAM


def split_streams(records):
    streams = {}
    for record in records:
        streams.setdefault(stream_of(record), []).append(record)
    return streams


def interleave(records, rng):
    """A random merge of the streams."""
    streams = [list(reversed(stream)) for stream in split_streams(records).values()]
    merged = []
    while streams:
        weights = [len(stream) for stream in streams]
        stream = rng.choices(streams, weights=weights)[0]
        merged.append(stream.pop())
        if not stream:
            streams.remove(stream)
    return merged


def alternate(records):
    """Round robin over the streams in order of first appearance."""
    streams = list(split_streams(records).values())
    merged = []
    for position in range(max((len(stream) for stream in streams), default=0)):
        for stream in streams:
            if position < len(stream):
                merged.append(stream[position])
    return merged


def grouped(records):
    """Each stream whole, one after the other, so records of one QP arrive back to back."""
    return [record for stream in split_streams(records).values() for record in stream]


def is_plain_ack(record):
    return record.rtype == L.REC_ACK and record.syndrome >> 5 == 0


def mangle(records, rng, coalesce=0.0, duplicate=0.0, swap=0.0, stats=None):
    """Per QP, drop ACKs that a later ACK of the burst covers, swap neighbouring ACKs and repeat
    ACKs and NAKs, then merge the streams at random. READ_RSP records keep their order."""
    stats = {} if stats is None else stats
    edited = []
    for key, stream in split_streams(records).items():
        if key == BUILD_STREAM:
            edited += stream
            continue

        # coalescing keeps the last ACK, which acknowledges everything before it
        kept = []
        for position, record in enumerate(stream):
            covered = any(is_plain_ack(later) for later in stream[position + 1:])
            if is_plain_ack(record) and covered and rng.random() < coalesce:
                stats["coalesced"] = stats.get("coalesced", 0) + 1
                continue
            kept.append(record)

        # disjoint pairs, so every swap leaves exactly one ACK behind a larger one
        position = 0
        while position < len(kept) - 1:
            if is_plain_ack(kept[position]) and is_plain_ack(kept[position + 1]) and rng.random() < swap:
                kept[position], kept[position + 1] = kept[position + 1], kept[position]
                stats["swapped"] = stats.get("swapped", 0) + 1
                position += 1
            position += 1

        # a copy follows its original at once, so a NAK copy never meets its own restart
        for record in kept:
            edited.append(record)
            if record.rtype == L.REC_ACK and rng.random() < duplicate:
                edited.append(replace(record))
                stats["repeated"] = stats.get("repeated", 0) + 1
    return interleave(edited, rng)


class Bursts:
    """Holds the record port for random spells, then offers what gathered back to back."""

    def __init__(self, env, rng, spell=(100, 600), **mangling):
        self.env = env
        self.rng = rng
        self.spell = spell
        self.mangling = mangling
        self.count = 0
        self.records = 0
        self.largest = 0
        self.stats = {}
        self._task = None

    def start(self):
        self._task = cocotb.start_soon(self._run())

    def stop(self):
        if self._task:
            self._task.cancel()
            self._task = None
        self.env.records.release()

    def _arrange(self, records):
        arranged = mangle(records, self.rng, stats=self.stats, **self.mangling)
        self.count += 1
        self.records += len(arranged)
        self.largest = max(self.largest, len(arranged))
        return arranged

    async def _run(self):
        port = self.env.records
        while True:
            port.hold()
            await ClockCycles(self.env.dut.clk, self.rng.randrange(*self.spell))
            port.release(self._arrange)
            while not port.idle():
                await ClockCycles(self.env.dut.clk, 4)


# -----------------------------------------------------------------------------
# Stimulus helpers
# -----------------------------------------------------------------------------


async def offer_together(env, records, budget=5000):
    """Queue the records so that they are offered on consecutive cycles, and wait for all."""
    port = env.records
    port.hold()
    pending = [port.send(record) for record in records]
    port.release()
    for entry in pending:
        await env.accepted(entry, budget)
    return pending


async def gather(env, count, budget=40000):
    """Wait until count records wait in the held record port and the peer owes none."""
    await env.wait_for(lambda: not env.peer.schedule and len(env.records.queue) >= count,
                       f"{count} records gathered", budget=budget)
    return len(env.records.queue)


def offer_gaps(pending):
    """Cycles without an offer between consecutive records of one release."""
    gaps = 0
    for earlier, later in zip(pending, pending[1:]):
        if later.offer_cycle is not None and earlier.accept_cycle is not None:
            gaps += max(0, later.offer_cycle - earlier.accept_cycle)
    return gaps


# -----------------------------------------------------------------------------
# Wire and counter checks
# -----------------------------------------------------------------------------


def request_psns(env, qpn):
    return [psn for _, _, psn in env.requests(qpn)]


async def wait_sent(env, qpn, psn, times=1, budget=50000):
    await env.wait_for(lambda: request_psns(env, qpn).count(psn) >= times,
                       f"QP {qpn} PSN 0x{psn:06x} sent {times} times", budget=budget)


COUNTER_REGISTERS = {
    "ack_drop_window": L.REG_CNT_ACK_DROP_WINDOW,
    "ack_drop_state":  L.REG_CNT_ACK_DROP_STATE,
    "retx":            L.REG_CNT_RETX,
    "timeout":         L.REG_CNT_TIMEOUT,
    "rnr_wait":        L.REG_CNT_RNR_WAIT,
    "nak_seq":         L.REG_CNT_NAK_SEQ,
    "nak_rnr":         L.REG_CNT_NAK_RNR,
    "nak_access":      L.REG_CNT_NAK_REMOTE_ACCESS,
    "nak_invalid":     L.REG_CNT_NAK_INVALID_REQ,
    "nak_op":          L.REG_CNT_NAK_REMOTE_OP,
}


def model_counts(env):
    return dict(env.model.counts)


async def check_counters(env, wanted=None):
    """Every recovery counter against the model, and the named ones also against wanted."""
    expected = model_counts(env)
    seen = {}
    for name, address in COUNTER_REGISTERS.items():
        seen[name] = await env.read(address)
        if seen[name] != expected[name]:
            env.checker.fault(f"CNT_{name.upper()} reads {seen[name]}, the model expects {expected[name]}")
        if wanted and name in wanted and seen[name] != wanted[name]:
            env.checker.fault(f"CNT_{name.upper()} reads {seen[name]}, expected {wanted[name]}")
    return seen


def check_restarts(env):
    """Every rewind the model accepted was answered by a restart at its PSN."""
    for qpn, qp in env.model.qps.items():
        if qp.state != L.QPS_RTS:
            continue
        if qp.rewind_psn is not None:
            env.checker.fault(f"QP {qpn}: rewind to 0x{qp.rewind_psn:06x} accepted, no request restarted there")
        rewound = [psn for psn, _ in qp.rewinds]
        restarted = [psn for psn, _ in qp.restarts]
        if rewound != restarted:
            env.checker.fault(f"QP {qpn}: rewinds to {[hex(p) for p in rewound]}, "
                              f"restarts at {[hex(p) for p in restarted]}")


def requests_between(env, start, end):
    """Request frames that started leaving in the cycles after start and before end."""
    return sum(1 for cycle, _, _, opcode, _, _ in env.frame_log
               if opcode in REQUEST_OPCODES and start < cycle < end)


def psn_offsets(env, qpn):
    base = env.qps[qpn].config.psn
    return [psn_diff(psn, base) for psn in request_psns(env, qpn)]


# -----------------------------------------------------------------------------
# Completions and idle checks of a QP whose responder the test plays
# -----------------------------------------------------------------------------


def statuses(env, qpn):
    return [(cqe.wqe_idx, cqe.status, cqe.syndrome) for _, cqe in env.completion_cycles if cqe.qpn == qpn]


def check_statuses(env, qpn, wanted):
    """wanted holds (WQE index, status, syndrome) in completion order."""
    seen = statuses(env, qpn)
    if seen != wanted:
        env.checker.fault(f"QP {qpn}: completions {seen}, expected {wanted}")


async def wait_until(env, cycle):
    if cycle > env.cycle():
        await ClockCycles(env.dut.clk, cycle - env.cycle())


async def wait_completed(env, qpn, budget=20000):
    state = env.qps[qpn]
    await env.wait_for(lambda: state.completed == state.posted, f"QP {qpn} completions", budget=budget)


async def wait_wire_quiet(env, qpn, cycles=100, budget=20000):
    """Wait until the QP has sent nothing for a while and the model owes it nothing."""
    start = env.cycle()
    while True:
        model = env.model.qps[qpn]
        last = max((cycle for cycle, _, _ in env.requests(qpn)), default=0)
        if not env.model.pending(qpn) and model.rewind_psn is None and env.cycle() - last >= cycles:
            return
        if env.cycle() - start > budget:
            env.checker.fault(f"QP {qpn} still sending after {budget} cycles")
            raise AssertionError(env.checker.faults[-1])
        await ClockCycles(env.dut.clk, 20)


async def acknowledge_all(env, qpn, quiet=100):
    """ACK of the last PSN the QP has sent, once it has gone quiet."""
    await wait_wire_quiet(env, qpn, quiet)
    await env.send_record(qpn, psn_add(env.model.qps[qpn].next_psn, -1))
    await wait_completed(env, qpn)


async def check_credits_idle(env, label):
    free = await env.read(L.REG_CREDIT_FREE)
    if free != L.PSN_CREDITS:
        env.checker.fault(f"{label}: CREDIT_FREE reads {free} when idle, expected {L.PSN_CREDITS}")
