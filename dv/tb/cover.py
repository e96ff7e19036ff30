# =============================================================================
# cover.py : test plan cover points and their sampling
# =============================================================================

import atexit
import json
import os
from collections import Counter
from pathlib import Path

from cocotb.task import current_task

from . import layouts as L
from .model import (
    OP_ACKNOWLEDGE,
    OP_READ_REQUEST,
    OP_READ_RSP_FIRST,
    OP_READ_RSP_LAST,
    OP_READ_RSP_MIDDLE,
    OP_READ_RSP_ONLY,
    OP_SEND_FIRST,
    OP_SEND_LAST,
    OP_SEND_MIDDLE,
    OP_SEND_ONLY,
    OP_WRITE_FIRST,
    OP_WRITE_LAST,
    OP_WRITE_MIDDLE,
    OP_WRITE_ONLY,
    SYN_KIND_ACK,
    SYN_SEQ,
    before,
    packet_count,
)

# -----------------------------------------------------------------------------
# Cover points
# -----------------------------------------------------------------------------

OPCODE_POINTS = {
    OP_SEND_FIRST:      "wire.send_first",
    OP_SEND_MIDDLE:     "wire.send_middle",
    OP_SEND_LAST:       "wire.send_last",
    OP_SEND_ONLY:       "wire.send_only",
    OP_WRITE_FIRST:     "wire.write_first",
    OP_WRITE_MIDDLE:    "wire.write_middle",
    OP_WRITE_LAST:      "wire.write_last",
    OP_WRITE_ONLY:      "wire.write_only",
    OP_READ_REQUEST:    "wire.read_request",
    OP_READ_RSP_FIRST:  "wire.read_response_first",
    OP_READ_RSP_MIDDLE: "wire.read_response_middle",
    OP_READ_RSP_LAST:   "wire.read_response_last",
    OP_READ_RSP_ONLY:   "wire.read_response_only",
    OP_ACKNOWLEDGE:     "wire.acknowledge",
}

COUNTER_POINTS = {
    L.REG_CNT_FRAMES:            "counter.frames",
    L.REG_CNT_QPC_ACCESS:        "counter.qpc_access",
    L.REG_CNT_REC_DROP:          "counter.rec_drop",
    L.REG_CNT_ACK_DROP_WINDOW:   "counter.ack_drop_window",
    L.REG_CNT_ACK_DROP_STATE:    "counter.ack_drop_state",
    L.REG_CNT_CMPL:              "counter.cmpl",
    L.REG_CNT_RETX:              "counter.retx",
    L.REG_CNT_TIMEOUT:           "counter.timeout",
    L.REG_CNT_RNR_WAIT:          "counter.rnr_wait",
    L.REG_CNT_NAK_SEQ:           "counter.nak_seq",
    L.REG_CNT_NAK_RNR:           "counter.nak_rnr",
    L.REG_CNT_NAK_REMOTE_ACCESS: "counter.nak_remote_access",
    L.REG_CNT_NAK_INVALID_REQ:   "counter.nak_invalid_req",
    L.REG_CNT_NAK_REMOTE_OP:     "counter.nak_remote_op",
    L.REG_CNT_BYTES_LO:          "counter.bytes",
}

INTERRUPT_POINTS = {
    L.INT_CQ_STALL: "interrupt.cq_stall",
    L.INT_REC_DROP: "interrupt.rec_drop",
    L.INT_ACK_DROP: "interrupt.ack_drop",
    L.INT_NAK:      "interrupt.nak",
    L.INT_TIMEOUT:  "interrupt.timeout",
    L.INT_QP_ERROR: "interrupt.qp_error",
    L.INT_CMD_DONE: "interrupt.cmd_done",
}

ERROR_LOG_POINTS = {
    L.CST_LOCAL_ACCESS:   "error_log.local_access",
    L.CST_REMOTE_ACCESS:  "error_log.remote_access",
    L.CST_REMOTE_INVALID: "error_log.remote_invalid",
    L.CST_REMOTE_OP:      "error_log.remote_op",
    L.CST_RETRY_EXCEEDED: "error_log.retry_exceeded",
    L.CST_RNR_EXCEEDED:   "error_log.rnr_retry_exceeded",
}

REMOTE_NAK_POINTS = {
    L.SYN_NAK_ACCESS:  "nak.remote_access",
    L.SYN_NAK_INVALID: "nak.invalid_request",
    L.SYN_NAK_OP:      "nak.remote_operational",
}

RESTART_POINTS = {
    "seq":     "recovery.restart_sequence",
    "rnr":     "recovery.restart_rnr",
    "implied": "recovery.restart_implied",
}

POINTS = (
    *OPCODE_POINTS.values(),
    "wire.mtu_256",
    "wire.mtu_512",
    "wire.mtu_1024",
    "wire.mtu_2048",
    "wire.mtu_4096",
    "wire.psn_wrap",
    "wire.zero_length_send",
    "wire.zero_length_write",
    "wire.ackreq_inside",
    "wire.ackreq_interval",
    "wire.solicited",
    "wire.frame_backpressure",

    "wqe.inline",
    "wqe.sge_crosses_4k",
    "wqe.sge_unaligned",
    "wqe.sge_empty",
    "wqe.sge_list_short",
    "wqe.four_slots",
    "wqe.ring_wrap",
    "ring.doorbell_race_wrap",
    "doorbell.queue_full",

    "read.split_credits",
    "read.split_256",
    "read.reissue_inside",
    "read.max_rd_reached",
    "dma.all_tags",
    "credit.exhausted",

    "ack.coalesced",
    "ack.duplicate",
    "ack.outside_window",
    "ack.past_live",
    "ack.drop_state",
    "record.backpressure",
    "record.unknown_type",

    "nak.sequence",
    "nak.sequence_copy",
    "nak.rnr",
    "nak.rnr_unlimited",
    *REMOTE_NAK_POINTS.values(),
    "nak.inside_message",
    "nak.inside_read",
    "nak.implied_by_read_response",
    "nak.implied_by_ack",
    "nak.implied_by_nak",

    *RESTART_POINTS.values(),
    "recovery.ack_timeout",
    "recovery.retry_reload",
    "replay.clamp",
    "replay.ignore",
    "replay.drop_live",
    "replay.read_one_response",

    "cqe.local_access_error",
    "cqe.retry_exceeded_timeout",
    "cqe.retry_exceeded_nak",
    "cqe.rnr_retry_exceeded",
    "cqe.flush_several",
    "cqe.flush_posted_after_error",
    "cq.full",
    "cq.wrap",

    "qp.modify_error",
    "qp.modify_reset",
    "qp.error_mid_message",
    "qp.error_during_recovery",
    "reset.mid_traffic",

    *COUNTER_POINTS.values(),
    *INTERRUPT_POINTS.values(),
    "interrupt.irq",
    *ERROR_LOG_POINTS.values(),
    "error_log.overrun",
    "register.slverr",
)

KNOWN = frozenset(POINTS)

# An APB access normally completes within this many cycles of its start
APB_CYCLES = 4
BEAT_BYTES = 32
PAYLOAD_TAGS = 32

# -----------------------------------------------------------------------------
# Registry
# -----------------------------------------------------------------------------


class Registry:
    """Hits per test of the simulator run, written next to its results file."""

    def __init__(self):
        self.tests = {}
        self.current = None
        self.path = None
        atexit.register(self.save)

    def begin(self, test):
        self.current = self.tests.setdefault(test, Counter())
        results = Path(os.environ.get("COCOTB_RESULTS_FILE", "results.xml"))
        self.path = results.with_name(results.stem.replace("results", "cover", 1) + ".json")

    def hit(self, name):
        if name not in KNOWN:
            raise KeyError(f"cover point {name} is not defined")
        if self.current is not None:
            self.current[name] += 1

    def save(self):
        if self.path is None:
            return
        content = {"points": list(POINTS), "tests": {test: dict(hits) for test, hits in self.tests.items()}}
        self.path.write_text(json.dumps(content, indent=1, sort_keys=True) + "\n")


registry = Registry()


def current_test():
    return current_task().get_name().removeprefix("Test ")


# -----------------------------------------------------------------------------
# Sampling
# -----------------------------------------------------------------------------


class Sampler:
    """Marks cover points from the environment's monitors and the model's decisions."""

    def __init__(self, env):
        self.env = env
        self.doorbells = {}
        self.consumer = {}
        self.flushed = Counter()
        self.posted_in_error = set()
        registry.begin(current_test())

    def hit(self, name):
        registry.hit(name)

    def save(self):
        registry.save()

    # frames

    def frame(self, packet, start_cycle, end_cycle, length):
        if packet.opcode in OPCODE_POINTS:
            self.hit(OPCODE_POINTS[packet.opcode])
        if end_cycle - start_cycle + 1 > -(-length // BEAT_BYTES):
            self.hit("wire.frame_backpressure")

    def request(self, qpn, packet):
        """The model's state before it checks a request packet."""
        model = self.env.model
        qp = model.qps[qpn]
        restart = qp.rewind_kind if qp.rewind_psn is not None and packet.psn == qp.rewind_psn else None
        return restart, model.counts["timeout"]

    def request_checked(self, qpn, packet, snapshot, faults):
        if faults:
            return
        restart, timeouts = snapshot
        env = self.env
        qp = env.model.qps[qpn]
        mtu = qp.config.mtu
        opcode = packet.opcode

        # packet shape
        if packet.psn == 0 and qp.config.psn != 0:
            self.hit("wire.psn_wrap")
        if opcode == OP_SEND_ONLY and not packet.payload:
            self.hit("wire.zero_length_send")
        if opcode == OP_WRITE_ONLY and packet.reth and packet.reth[2] == 0:
            self.hit("wire.zero_length_write")
        if opcode in (OP_SEND_FIRST, OP_SEND_MIDDLE, OP_WRITE_FIRST, OP_WRITE_MIDDLE):
            if len(packet.payload) == mtu:
                self.hit(f"wire.mtu_{mtu}")
            if packet.ackreq:
                self.hit("wire.ackreq_interval" if env.glb.ackreq_log2 else "wire.ackreq_inside")
        if packet.se:
            self.hit("wire.solicited")

        # restarts
        if restart in RESTART_POINTS:
            self.hit(RESTART_POINTS[restart])
        if env.model.counts["timeout"] > timeouts:
            self.hit("recovery.ack_timeout")

        # Read requests
        if opcode != OP_READ_REQUEST or not packet.reth or not qp.requests:
            return
        message = qp.requests[-1]

        # a timeout starts its replay while the model checks the restart
        replay = qp.replay and before(packet.psn, qp.horizon)
        responses = packet_count(packet.reth[2], mtu)
        unfinished = qp.head is not None and qp.head.index == message.wqe_idx
        if unfinished and replay and responses == 1:
            self.hit("replay.read_one_response")
        elif unfinished and responses == 256:
            self.hit("read.split_256")
        elif unfinished:
            self.hit("read.split_credits")
        if restart and packet.reth[0] != message.posted.wqe.remote_addr:
            self.hit("read.reissue_inside")
        if len(qp.read_requests) >= (qp.config.max_rd or 16):
            self.hit("read.max_rd_reached")

    # records

    def record(self, pending):
        """Record port samples, and the model's state before it applies the record."""
        record = pending.record
        if record.rtype not in (L.REC_ACK, L.REC_READ_RSP, L.REC_BUILD_ACK, L.REC_BUILD_RD):
            self.hit("record.unknown_type")
        waited = pending.accept_cycle - pending.offer_cycle if pending.offer_cycle is not None else 0
        if record.rtype in (L.REC_ACK, L.REC_READ_RSP) and waited > 1:
            self.hit("record.backpressure")
        qp = self.env.model.qps.get(record.qpn)
        if qp is None:
            return None
        live = qp.rewind_psn if qp.rewind_psn is not None else qp.next_psn
        return qp.una, qp.retry_left, qp.replay, live

    def record_applied(self, record, action, snapshot):
        qp = self.env.model.qps.get(record.qpn)
        if qp is None or snapshot is None:
            return
        una, retry_left, replay, live = snapshot
        is_ack = record.rtype == L.REC_ACK and record.syndrome >> 5 == SYN_KIND_ACK

        if action == "ack":
            retired = [m for m in qp.requests if not before(m.last_psn, una) and before(m.last_psn, qp.una)]
            if len(retired) > 1:
                self.hit("ack.coalesced")
            if retry_left < qp.config.retry_cnt == qp.retry_left:
                self.hit("recovery.retry_reload")
        elif action == "drop_window" and record.rtype == L.REC_ACK:
            behind = before(record.psn, una)
            self.hit("ack.duplicate" if behind and is_ack else "ack.outside_window")
        elif action == "drop_state":
            self.hit("ack.drop_state")
        elif action == "rewind":
            self.hit("nak.sequence")
        elif action == "copy":
            self.hit("nak.sequence_copy")
        elif action == "rnr":
            self.hit("nak.rnr")
            if qp.config.rnr_retry == 7 and len(qp.rnr_waits) > 7:
                self.hit("nak.rnr_unlimited")
        elif action == "error" and record.syndrome in REMOTE_NAK_POINTS:
            self.hit(REMOTE_NAK_POINTS[record.syndrome])
        elif action == "implied":
            if record.rtype == L.REC_READ_RSP:
                self.hit("nak.implied_by_read_response")
            else:
                self.hit("nak.implied_by_ack" if is_ack else "nak.implied_by_nak")
        elif action == "ignored":
            self.hit("replay.ignore")
        elif action == "drop_live":
            self.hit("replay.drop_live")

        if action == "clamped" or action == "ack" and is_ack and not before(record.psn, live):
            self.hit("replay.clamp" if replay else "ack.past_live")

        # a sequence error that lands after the first PSN of a message
        if action in ("rewind", "implied"):
            psn = qp.rewinds[-1][0]
            for message in qp.requests:
                if before(message.first_psn, psn) and not before(message.last_psn, psn):
                    self.hit("nak.inside_read" if message.is_read else "nak.inside_message")
                    break

    # completions

    def posted(self, qpn, index):
        if self.env.model.qps[qpn].state == L.QPS_ERROR:
            self.posted_in_error.add((qpn, index))

    def completion(self, cqe):
        qpn = cqe.qpn
        status = cqe.status
        if status == L.CST_FLUSHED:
            self.flushed[qpn] += 1
            if self.flushed[qpn] > 1:
                self.hit("cqe.flush_several")
            if (qpn, cqe.wqe_idx) in self.posted_in_error:
                self.hit("cqe.flush_posted_after_error")
            return
        self.flushed[qpn] = 0
        if status == L.CST_LOCAL_ACCESS:
            self.hit("cqe.local_access_error")
        elif status == L.CST_RETRY_EXCEEDED:
            self.hit("cqe.retry_exceeded_nak" if cqe.syndrome == SYN_SEQ else "cqe.retry_exceeded_timeout")
        elif status == L.CST_RNR_EXCEEDED:
            self.hit("cqe.rnr_retry_exceeded")
        elif status == L.CST_SUCCESS:
            self._wqe_shape(qpn, cqe.wqe_idx)

    def _wqe_shape(self, qpn, index):
        qp = self.env.model.qps[qpn]
        posted = next((p for p in qp.order if p.index == index), None)
        if posted is None:
            return
        wqe = posted.wqe
        size = qp.config.ring_slots
        if wqe.slots == 4:
            self.hit("wqe.four_slots")
        if index % size + wqe.slots > size:
            self.hit("wqe.ring_wrap")
        if wqe.inline is not None:
            self.hit("wqe.inline")
            return
        if posted.kind == "read" or not wqe.sges:
            return
        for sge in wqe.sges:
            if sge.length == 0:
                self.hit("wqe.sge_empty")
                continue
            if sge.addr // 4096 != (sge.addr + sge.length - 1) // 4096:
                self.hit("wqe.sge_crosses_4k")
            if sge.addr % BEAT_BYTES:
                self.hit("wqe.sge_unaligned")
        if sum(sge.length for sge in wqe.sges) < wqe.length:
            self.hit("wqe.sge_list_short")

    def completions_taken(self, cq, ci_before, taken):
        if not taken:
            return
        if ci_before % cq.size + taken >= cq.size:
            self.hit("cq.wrap")
        if (cq.ci - self.consumer.get(cq.cqn, 0)) & 0xFFFF == cq.size:
            self.hit("cq.full")

    # registers

    def register(self, address, value, write, error, cycles=0):
        if error:
            self.hit("register.slverr")
            return
        if write:
            self._register_write(address, value, cycles)
            return
        if address in COUNTER_POINTS and value:
            self.hit(COUNTER_POINTS[address])
        elif address == L.REG_INT_STATUS:
            for bit, name in INTERRUPT_POINTS.items():
                if value & bit:
                    self.hit(name)
            irq = self.env.dut.irq.value
            if irq.is_resolvable and int(irq):
                self.hit("interrupt.irq")
        elif address == L.REG_CREDIT_FREE and value == 0:
            self.hit("credit.exhausted")
        elif L.REG_ERR_BASE < address < L.REG_CNT_FRAMES and address % L.REG_ERR_STRIDE == 0:
            status = (address - L.REG_ERR_BASE) // L.REG_ERR_STRIDE
            if value >> 31 and status in ERROR_LOG_POINTS:
                self.hit(ERROR_LOG_POINTS[status])
            if value >> 30 & 1:
                self.hit("error_log.overrun")

    def _register_write(self, address, value, cycles):
        if address == L.REG_DOORBELL:
            self._doorbell(value, cycles)
            return
        if not L.REG_CQ_BASE <= address < L.REG_LIMIT:
            return

        # a size write also clears the CQ's indices
        cqn, offset = divmod(address - L.REG_CQ_BASE, L.REG_CQ_STRIDE)
        if offset == L.CQ_CI:
            self.consumer[cqn] = value & 0xFFFF
        elif offset == L.CQ_LOG_SIZE:
            self.consumer[cqn] = 0

    def _doorbell(self, value, cycles):
        if cycles > APB_CYCLES:
            self.hit("doorbell.queue_full")
        qpn = value >> 16 & 0x3FF
        pi = value & 0xFFFF
        state = self.env.qps.get(qpn)
        if state is None:
            return
        owner, previous = self.doorbells.get(qpn, (None, None))
        if owner is not state:
            previous = state.config.wqe_idx
        self.doorbells[qpn] = (state, pi)
        size = state.config.ring_slots
        if pi // size == previous // size:
            return
        low, high = state.ring_base, state.ring_base + 64 * size
        if any(burst.arid >= PAYLOAD_TAGS and low <= burst.addr < high for burst in self.env.host.pending):
            self.hit("ring.doorbell_race_wrap")

    # host memory and commands

    def host_read(self, arid, addr, beats, user):
        if arid < PAYLOAD_TAGS and self.env.host.outstanding_payload >= PAYLOAD_TAGS:
            self.hit("dma.all_tags")

    def modify(self, qpn, state):
        qp = self.env.model.qps[qpn]
        if state == L.QPS_RESET:
            self.hit("qp.modify_reset")
            return
        if state != L.QPS_ERROR or qp.state != L.QPS_RTS:
            return
        self.hit("qp.modify_error")
        if qp.head is not None and 0 < qp.offset < qp.head.wqe.message_length:
            self.hit("qp.error_mid_message")
        if qp.rewind_psn is not None:
            self.hit("qp.error_during_recovery")

    def reset(self, busy):
        if busy:
            self.hit("reset.mid_traffic")
