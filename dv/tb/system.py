# =============================================================================
# system.py : port probes and QP helpers for system tests
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from . import layouts as L
from .frames import parse_frame
from .layouts import Cqe, Record
from .model import REQUEST_OPCODES, packet_count, psn_add

LINK_RATE = 100e9
WIRE_OVERHEAD = 8 + 12 + 4      # preamble, IFG and FCS

# per-cycle flags of PortProbe
REC_VALID = 0x01
REC_READY = 0x02
TX_VALID  = 0x04
TX_READY  = 0x08
AW_STALL  = 0x10
W_STALL   = 0x20
AW_DONE   = 0x40


def high(signal):
    value = signal.value
    return value.is_resolvable and int(value) != 0


# -----------------------------------------------------------------------------
# Port probe
# -----------------------------------------------------------------------------


class PortProbe:
    """Record port and frame output handshakes, one flag byte per cycle."""

    def __init__(self, dut, cycle):
        self.dut = dut
        self.cycle = cycle
        self.first = None
        self.flags = bytearray()
        self._task = None

    def start(self):
        self.first = self.cycle() + 1
        self.flags = bytearray()
        self._task = cocotb.start_soon(self._run())

    def stop(self):
        if self._task:
            self._task.cancel()
            self._task = None

    async def _run(self):
        dut = self.dut
        edge = RisingEdge(dut.clk)
        while True:
            await edge
            value = 0
            if high(dut.s_axis_rec_tvalid):
                value |= REC_VALID
            if high(dut.s_axis_rec_tready):
                value |= REC_READY
            if high(dut.m_axis_tx_tvalid):
                value |= TX_VALID
            if high(dut.m_axis_tx_tready):
                value |= TX_READY
            if high(dut.m_axi_awvalid):
                value |= AW_DONE if high(dut.m_axi_awready) else AW_STALL
            if high(dut.m_axi_wvalid) and not high(dut.m_axi_wready):
                value |= W_STALL
            self.flags.append(value)

    def window(self, start, end):
        """Handshake counts over the cycles from start up to end."""
        low = max(0, start - self.first)
        high_index = max(low, min(len(self.flags), end - self.first))
        counts = {
            "cycles": high_index - low,
            "rec_offered": 0,
            "rec_accepted": 0,
            "rec_stalled": 0,
            "rec_stalled_tx_idle": 0,
            "tx_beats": 0,
            "tx_backpressure": 0,
            "tx_idle": 0,
            "writes": 0,
            "write_stalls": 0,
        }
        for value in self.flags[low:high_index]:
            if value & REC_VALID:
                counts["rec_offered"] += 1
                if value & REC_READY:
                    counts["rec_accepted"] += 1
                else:
                    counts["rec_stalled"] += 1
                    if not value & TX_VALID:
                        counts["rec_stalled_tx_idle"] += 1
            if value & TX_VALID:
                if value & TX_READY:
                    counts["tx_beats"] += 1
                else:
                    counts["tx_backpressure"] += 1
            else:
                counts["tx_idle"] += 1
            if value & AW_DONE:
                counts["writes"] += 1
            if value & (AW_STALL | W_STALL):
                counts["write_stalls"] += 1
        return counts


def wire_seconds(frame_lengths):
    """Time that frames of these lengths take on a 100 Gb/s link with preamble, IFG and FCS."""
    return sum(length + WIRE_OVERHEAD for length in frame_lengths) * 8 / LINK_RATE


# -----------------------------------------------------------------------------
# Wire views of one QP
# -----------------------------------------------------------------------------


def wire_restarts(env, qpn):
    """(PSN before, PSN after) wherever a request of the QP does not follow the one before it.
    Valid only for QPs that send no Read request."""
    restarts = []
    previous = None
    for _, _, frame_qpn, opcode, psn, _ in env.frame_log:
        if frame_qpn != qpn or opcode not in REQUEST_OPCODES:
            continue
        if previous is not None and psn != psn_add(previous, 1):
            restarts.append((previous, psn))
        previous = psn
    return restarts


def requests_of(env, qpn):
    dest = env.qps[qpn].config.dest_qpn.to_bytes(3, "big")
    packets = []
    for frame in env.captured[env.frames_at_reset:]:
        if bytes(frame[47:50]) != dest:
            continue
        packet, _ = parse_frame(frame)
        if packet.opcode in REQUEST_OPCODES:
            packets.append(packet)
    return packets


# -----------------------------------------------------------------------------
# QP bookkeeping
# -----------------------------------------------------------------------------


def forget_qp(env, qpn):
    """Drop every expectation of a QP whose work is discarded without completions."""
    state = env.qps[qpn]
    model = env.model.qps[qpn]
    model.posted.clear()
    model.head = None
    model.requests.clear()
    model.rewind_psn = None
    env.model.expected_completions[qpn].clear()
    state.posted = state.completed
    state.posted_slots = state.completed_slots
    state.slots_by_index.clear()
    env.peer.qps.pop(qpn, None)
    env.peer.schedule[:] = [entry for entry in env.peer.schedule if entry[2].qpn != qpn]


def silence_peer(env, qpn):
    """The remote peer ignores the QP, so the test drives its records itself."""
    env.peer.qps.pop(qpn, None)


async def wait_requests(env, qpn, count, budget=40000):
    """Wait until the model has matched count request packets of the QP."""
    start = env.cycle()
    while env.model.qps[qpn].sent_packets < count:
        if env.cycle() - start > budget:
            env.checker.fault(f"QP {qpn}: {env.model.qps[qpn].sent_packets} of {count} requests after {budget} cycles")
            raise AssertionError(env.checker.faults[0])
        await ClockCycles(env.dut.clk, 20)


def uncompleted(env, qpn):
    """Ring indices of the QP's posted WQEs that have not completed, oldest first."""
    return list(env.qps[qpn].slots_by_index)


async def flush_on_error(env, qpn):
    """MODIFY the QP to ERROR with the peer silenced. Every WQE not completed is expected FLUSHED
    from the command write on, and packets already past check-in may still leave."""
    await env.modify_qp(qpn, L.QPS_ERROR)
    env.peer.qps.pop(qpn, None)
    env.peer.schedule[:] = [entry for entry in env.peer.schedule if entry[2].qpn != qpn]


async def remote_error(env, qpn, syndrome):
    """A Send, a 600-byte Write and two Sends on an idle QP whose peer is silent. The Send is
    acknowledged and the Write's second packet answered with a remote error NAK. Returns the
    NAK PSN."""
    silence_peer(env, qpn)
    first = env.model.qps[qpn].next_psn
    sent = env.model.qps[qpn].sent_packets
    indices = [await env.post(qpn, wqe) for wqe in (
        env.send_wqe(40), env.write_wqe(600, pieces=2), env.send_wqe(20), env.send_wqe(0))]
    await wait_requests(env, qpn, sent + 3 + packet_count(600, env.qps[qpn].config.mtu))
    await env.accepted(env.records.send(Record(L.REC_ACK, qpn=qpn, psn=first, syndrome=L.SYN_ACK)))
    nak_psn = psn_add(first, 2)
    expected = env.model.expected_completions[qpn]
    kept = [cqe for cqe in expected if cqe.wqe_idx == indices[0]]
    expected.clear()
    expected.extend(kept)
    expected.append(Cqe(indices[1], qpn, L.WQE_WRITE, ERROR_STATUS[syndrome], syndrome))
    for index in indices[2:]:
        expected.append(Cqe(index, qpn, L.WQE_SEND, L.CST_FLUSHED))
    env.recovery_events += 1
    await env.accepted(env.records.send(Record(L.REC_ACK, qpn=qpn, psn=nak_psn, syndrome=syndrome)))
    return nak_psn


# -----------------------------------------------------------------------------
# APB pins driven directly
# -----------------------------------------------------------------------------


def apb_idle(dut):
    dut.s_apb_psel.value = 0
    dut.s_apb_penable.value = 0
    dut.s_apb_pwrite.value = 0


async def apb_pin_access(dut, address, data=None, limit=20):
    """One APB access from its setup phase in the current cycle, with the APB master idle.
    Returns (access-phase cycles, prdata, pslverr), cycles None on no PREADY."""
    dut.s_apb_paddr.value = address
    dut.s_apb_pwrite.value = int(data is not None)
    dut.s_apb_pwdata.value = data or 0
    dut.s_apb_pstrb.value = 0xF
    dut.s_apb_pprot.value = 0
    dut.s_apb_psel.value = 1
    dut.s_apb_penable.value = 0
    await RisingEdge(dut.clk)
    dut.s_apb_penable.value = 1
    for cycles in range(1, limit + 1):
        await RisingEdge(dut.clk)
        if high(dut.s_apb_pready):
            result = (cycles, int(dut.s_apb_prdata.value), high(dut.s_apb_pslverr))
            apb_idle(dut)
            return result
    apb_idle(dut)
    return None, 0, False


def qp_command_word(qpn, command, state=0):
    return qpn | (command << 16) | (state << 24)


def doorbell_word(qpn, pi):
    return (qpn << 16) | pi


ERROR_STATUS = {
    L.SYN_NAK_ACCESS: L.CST_REMOTE_ACCESS,
    L.SYN_NAK_INVALID: L.CST_REMOTE_INVALID,
    L.SYN_NAK_OP: L.CST_REMOTE_OP,
}


# -----------------------------------------------------------------------------
# Request loss
# -----------------------------------------------------------------------------


class LossyLink:
    """Loses request packets on the way to the peer.

    Only a packet that the peer would take in sequence is lost. No ACK timeout is built, so a
    loss must always be answered by a NAK: the QP must have a later packet to send, and the
    packet must not be the restart of an earlier NAK, because the peer stays silent on
    out-of-sequence packets until the restart arrives.
    """

    def __init__(self, env, rate, rng):
        self.env = env
        self.rate = rate
        self.rng = rng
        self.lost = 0
        self.deliver = env.peer.receive
        env.peer.receive = self.receive

    def receive(self, qpn, packet):
        peer_qp = self.env.peer.qps.get(qpn)
        if (
            peer_qp is not None
            and packet.psn == peer_qp.epsn
            and not peer_qp.nak_sent
            and self.env.model.pending(qpn)
            and self.rng.random() < self.rate
        ):
            self.lost += 1
            return
        self.deliver(qpn, packet)
