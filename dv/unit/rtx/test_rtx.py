# =============================================================================
# test_rtx.py : message tracking, retirement and credit return
# =============================================================================

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

TOPLEVEL = "lyr_rtx"
SOURCES = [
    "rtl/lyr_pkg.sv",
    "rtl/lyr_regs_pkg.sv",
    "rtl/lyr_fifo.sv",
    "rtl/lyr_ram_1p.sv",
    "rtl/lyr_ram_1r1w.sv",
    "rtl/lyr_rtx_pkg.sv",
    "rtl/lyr_rtx_walk.sv",
    "rtl/lyr_rtx_rows.sv",
    "rtl/lyr_rtx_notify.sv",
    "rtl/lyr_sched_pick.sv",
    "rtl/lyr_rtx_errors.sv",
    "rtl/lyr_rtx_select.sv",
    "rtl/lyr_rtx_recover.sv",
    "rtl/lyr_rtx_pick.sv",
    "rtl/lyr_rtx_lookup.sv",
    "rtl/lyr_rtx_bound.sv",
    "rtl/lyr_rtx_decide.sv",
    "rtl/lyr_rtx_finish.sv",
    "rtl/lyr_rtx_mem.sv",
    "dv/unit/rtx/lyr_rtx_timer_tb.sv",
    "rtl/lyr_rtx.sv",
]

# -----------------------------------------------------------------------------
# Layouts, most significant field first
# -----------------------------------------------------------------------------

PSN_MOD = 1 << 24
PERIOD_PS = 1740
CREDITS = 4096
POOL = 5120

QPS_RESET = 0
QPS_INIT = 1
QPS_RTS = 3
QPS_ERROR = 6
ISS_MESSAGE = 0
ISS_READ = 1
ISS_HOLD_ACK = 2
ISS_REPLAY = 3
WQE_SEND = 0
WQE_WRITE = 1
WQE_READ = 2

RTX_CFG = [("modify", 1), ("qpn", 10), ("cqn", 5), ("pmtu", 3), ("timeout", 5), ("retry_cnt", 3),
           ("rnr_retry", 3), ("max_rd", 5), ("psn", 24), ("state", 3)]
ISSUE = [("kind", 2), ("qpn", 10), ("wqe_idx", 16), ("slots", 3), ("wqe_op", 2),
         ("first_psn", 24), ("last_psn", 24), ("done", 1)]
ACK = [("is_rd_rsp", 1), ("qpn", 10), ("psn", 24), ("syndrome", 8), ("bth_opcode", 8)]
RD_ERR = [("qpn", 10), ("wqe_idx", 16)]
CMPL = [("qpn", 10), ("cqn", 5), ("wqe_idx", 16), ("opcode", 8), ("status", 8), ("syndrome", 8)]
HOLD = [("qpn", 10), ("set", 1)]
FLUSH = [("qpn", 10), ("idx", 16), ("mode", 2)]
FLUSH_REC = [("qpn", 10), ("wqe_idx", 16), ("slots", 3), ("wqe_op", 2)]
TMR_CMD = [("qpn", 10), ("op", 2), ("code", 5)]
TMR_FIRE = [("qpn", 10), ("kind", 2)]
QPC_REQ = [("op", 2), ("qpn", 10), ("wdata", 512)]
QPC_RSP = [("qpn", 10), ("rdata", 512)]
STAT_EV = [("nak_seq", 1), ("nak_rnr", 1), ("nak_remote_access", 1), ("nak_invalid_req", 1),
           ("nak_remote_op", 1), ("drop_window", 1), ("drop_state", 1), ("timeout", 1),
           ("rnr_wait", 1), ("retx", 13), ("err_valid", 1), ("err_qpn", 10), ("err_cause", 8),
           ("err_psn", 24)]

QPC_READ = 0
QPC_WRITE = 1
SYN_NAK_SEQ = 0x60
SYN_NAK_INVALID = 0x61
SYN_NAK_ACCESS = 0x62
SYN_NAK_OP = 0x63
SYN_RNR = 0x20
FLUSH_REWIND = 0
FLUSH_ERROR = 1
FLUSH_RESET = 2
TMR_DISARM = 0
TMR_ACK = 1
TMR_RNR = 2

CST_SUCCESS = 0
CST_LOCAL_ACCESS = 1
CST_REMOTE_ACCESS = 2
CST_REMOTE_INVALID = 3
CST_REMOTE_OP = 4
CST_RETRY_EXCEEDED = 5
CST_RNR_EXCEEDED = 6
CST_FLUSHED = 7

# record choice of the design, sampled to apply records in its order
PICKS = ("take_cfg", "take_append", "take_extend", "take_live", "take_other", "take_rec",
         "take_ack", "take_junk", "take_fire", "take_flush", "rec_cfg", "rec_err", "rec_fire",
         "rec_nak", "ack_implied", "enter_ack")

# block of the design that holds each probed signal
PROBE_BLOCKS = {name: "u_pick" for name in PICKS}
PROBE_BLOCKS.update(enter_ack="u_decide", fresh="u_mem", free_len="u_mem",
                    b_forward="u_decide.u_bound", c_forward="u_decide.u_bound")


def probe(dut, name):
    """Signal of the design under test, wherever the split placed it."""
    block = dut
    for part in PROBE_BLOCKS.get(name, "").split("."):
        if part:
            block = getattr(block, part)
    return getattr(block, name)

# send state at the top of the QP context word
SEND_PSN = (488, 24)
SEND_WQE = (472, 16)
SEND_MSG_OFS = (440, 32)
SEND_SGE_IDX = (436, 4)
SEND_SGE_OFS = (404, 32)
SEND_REPLAY = (403, 1)
SEND_HORIZON = (379, 24)
STATE = (0, 3)


def field_get(word, place):
    low, width = place
    return (word >> low) & ((1 << width) - 1)


def field_set(word, place, value):
    low, width = place
    mask = ((1 << width) - 1) << low
    return (word & ~mask) | ((value << low) & mask)


def pack(layout, **fields):
    value = 0
    for name, width in layout:
        field = fields.get(name, 0)
        assert 0 <= field < (1 << width), f"{name}={field} does not fit {width} bits"
        value = (value << width) | field
    return value


def unpack(layout, value):
    fields = {}
    for name, width in reversed(layout):
        fields[name] = value & ((1 << width) - 1)
        value >>= width
    return fields


def psn_add(psn, count):
    return (psn + count) % PSN_MOD


def psn_diff(later, earlier):
    return (later - earlier) % PSN_MOD


# -----------------------------------------------------------------------------
# Reference model of the tracking and recovery rules
# -----------------------------------------------------------------------------


class Message:
    def __init__(self, wqe_idx, op, slots, first, last, done):
        self.wqe_idx = wqe_idx
        self.op = op
        self.slots = slots
        self.first = first
        self.last = last
        self.done = done


class QpModel:
    def __init__(self, qpn, cqn, psn, state, retry_cnt=7, rnr_retry=7, timeout=14):
        self.qpn = qpn
        self.cqn = cqn
        self.state = state
        self.una = psn
        self.nxt = psn
        self.messages = deque()
        self.retry_cnt = retry_cnt
        self.rnr_retry = rnr_retry
        self.retry_left = retry_cnt
        self.rnr_left = rnr_retry
        self.timeout = timeout
        self.nak_psn = None
        self.rnr_wait = False
        self.tail = None            # head fields of the newest message
        self.replay = False
        self.ignore = False
        self.horizon = 0
        self.live = psn


class Outcome:
    """What one recovery must do at the ports: drop, rewind, error or reset."""

    def __init__(self, kind, qpn, **fields):
        self.kind = kind
        self.qpn = qpn
        self.__dict__.update(fields)

    def __repr__(self):
        return f"Outcome({self.__dict__})"


class TrackingModel:
    """Acknowledgement and recovery rules of the specification, in the design's order.

    A record with PSN p walks the QP's messages from the oldest. A Send or
    Write that ends at or before p completes. One that ends after p takes an
    ACK up to p, and stops a Read response. A Read takes only a response at
    the expected PSN (the oldest unacknowledged one), which completes it at its
    last PSN once no further request follows. Anything else reaching a Read is
    an implied sequence error, which here only stops the walk.
    """

    def __init__(self):
        self.qps = {}
        self.credits = 0
        self.completions = {}
        self.drops = 0
        self.drop_state = 0
        self.naks = 0
        self.implied = 0
        self.in_use = 0
        self.peak = 0
        self.errors = []            # (qpn, status, psn) of logged errors

    def config(self, qpn, cqn, psn, state, modify=0, retry_cnt=7, rnr_retry=7, timeout=14):
        qp = self.qps.get(qpn)
        self.completions.setdefault(qpn, deque())
        if modify:
            if qp is not None:
                qp.state = state
            return
        if qp is None or not qp.messages:
            self.qps[qpn] = QpModel(qpn, cqn, psn, state, retry_cnt, rnr_retry, timeout)
        else:
            qp.cqn = cqn
            qp.state = state
            qp.retry_cnt = qp.retry_left = retry_cnt
            qp.rnr_retry = qp.rnr_left = rnr_retry
            qp.timeout = timeout

    def issue(self, kind, qpn, wqe_idx=0, slots=1, op=0, first=0, last=0, done=1):
        if kind == ISS_HOLD_ACK:
            return
        qp = self.qps[qpn]
        if kind == ISS_REPLAY and op != WQE_READ:
            qp.live = psn_add(last, 1)
            return
        assert first == qp.nxt, f"QP {qpn}: record starts at {first}, expected {qp.nxt}"
        # a Send or Write record stands for its first packet, a Read request for all its PSNs
        qp.live = psn_add(first if op != WQE_READ else last, 1)
        if kind == ISS_MESSAGE:
            qp.tail = (wqe_idx, op, slots, first)
        else:
            # a further Read request takes an entry of its own, named by the message's head
            assert qp.tail[1] == WQE_READ and qp.tail[0] == wqe_idx
            wqe_idx, op, slots, first = qp.tail
        qp.messages.append(Message(wqe_idx, op, slots, first, last, done))
        self.in_use += 1
        self.peak = max(self.peak, self.in_use)
        qp.nxt = psn_add(last, 1)

    def in_window(self, qp, psn):
        offset = psn_diff(psn, qp.una)
        if qp.replay and offset < psn_diff(qp.horizon, qp.una):
            return True
        return bool(qp.messages) and offset < psn_diff(qp.nxt, qp.una)

    def ack(self, qpn, psn, syndrome=0, is_rsp=False):
        """An ACK or Read response. Returns True for an implied sequence error still to act."""
        qp = self.qps.get(qpn)
        if qp is None or qp.state != QPS_RTS:
            self.drops += 1
            self.drop_state += 1
            return False
        if not self.in_window(qp, psn):
            self.drops += 1
            return False
        live_offset = psn_diff(qp.live, qp.una)
        if psn_diff(psn, qp.una) >= live_offset:
            if is_rsp:
                self.drops += 1
                return False
            if live_offset == 0:
                return False
            psn = psn_add(qp.live, -1)
        if not qp.messages:
            return False
        start = qp.una
        implied = self.walk(qp, psn, is_rsp)
        if qp.una != start and not implied:
            qp.retry_left = qp.retry_cnt
            qp.rnr_left = qp.rnr_retry
            qp.nak_psn = None
            if is_rsp:
                qp.ignore = False
        self.replay_end(qp, start)
        return implied and not qp.ignore

    def replay_end(self, qp, start):
        if qp.replay and psn_diff(qp.una, start) >= psn_diff(qp.horizon, start):
            qp.replay = False
            qp.ignore = False

    def walk(self, qp, psn, is_rsp):
        """Retire what PSN p acknowledges. Returns True where a Read missing a response stops it."""
        offset = psn_diff(psn, qp.una)
        start = qp.una
        implied = False
        while qp.messages:
            message = qp.messages[0]
            if message.op == WQE_READ and psn_add(message.last, 1) == qp.una:
                # a Read request rewound inside its range has all it will get
                qp.messages.popleft()
                self.in_use -= 1
                continue
            ends = psn_diff(message.last, start) <= offset
            if message.op != WQE_READ:
                if ends:
                    qp.una = psn_add(message.last, 1)
                    if not message.done:
                        break
                    self.retire(qp)
                    if psn_diff(message.last, start) == offset:
                        break
                    continue
                if is_rsp:
                    self.drops += 1
                else:
                    qp.una = psn_add(psn, 1)
                break
            if is_rsp and psn == qp.una:
                qp.una = psn_add(psn, 1)
                if psn == message.last and message.done:
                    self.retire(qp)
                elif psn == message.last:
                    qp.messages.popleft()
                    self.in_use -= 1
            else:
                self.implied += 1
                implied = True
            break
        self.credits += psn_diff(qp.una, start)
        return implied

    def nak_window(self, qp, psn):
        """A NAK is taken only for a QP in RTS with PSN p in the window, and not in an RNR wait."""
        if qp is None or qp.state != QPS_RTS:
            self.drops += 1
            self.drop_state += 1
            return False
        if not self.in_window(qp, psn) or qp.rnr_wait:
            self.drops += 1
            return False
        return True

    def live_cut(self, qp, psn):
        """A NAK acknowledges nothing at or past the live PSN."""
        if psn_diff(psn, qp.una) > psn_diff(qp.live, qp.una):
            return qp.live
        return psn

    def ack_before(self, qp, psn):
        """A NAK's acknowledgement of the PSNs before p. Returns True if it passed a missing response."""
        start = qp.una
        implied = False
        if psn != qp.una:
            count = self.implied
            implied = self.walk(qp, psn_add(psn, -1), False)
            self.implied = count
        self.replay_end(qp, start)
        return implied

    def nak_check(self, qpn, psn, syndrome):
        """A NAK's check on the ACK path, before any hold. Returns True if it is dropped there."""
        qp = self.qps.get(qpn)
        if not self.nak_window(qp, psn):
            return True
        if syndrome == SYN_NAK_SEQ and qp.nak_psn == psn:
            self.drops += 1
            return True
        return False

    def recover(self, event, context, live_psn, wqe_of_ctx, pmtu, posted):
        """Apply one recovery event. Returns the Outcome the ports must show."""
        kind = event["kind"]
        qpn = event["qpn"]
        qp = self.qps.get(qpn)
        if kind == "nak":
            psn = event["psn"]
            syndrome = event["syndrome"]
            if not self.nak_window(qp, psn):
                return Outcome("drop", qpn)
            if syndrome == SYN_NAK_SEQ and qp.nak_psn == psn:
                self.drops += 1
                return Outcome("drop", qpn)
            self.naks += 1
            # the recovery is cut back to the live PSN as it stands then
            bound = self.live_cut(qp, psn)
            if self.ack_before(qp, bound):
                if qp.ignore:
                    return Outcome("drop", qpn)
                return self.implied_error(qp, live_psn, pmtu, wqe_of_ctx, posted)
            if syndrome >> 5 == 1:
                if qp.rnr_left == 0:
                    return self.to_error(qp, CST_RNR_EXCEEDED, self.oldest(qp, wqe_of_ctx),
                                         syndrome, psn, live_psn, wqe_of_ctx, posted)
                if qp.rnr_left != 7:
                    qp.rnr_left -= 1
                outcome = self.rewind(qp, live_psn, pmtu, wqe_of_ctx=wqe_of_ctx)
                qp.rnr_wait = True
                outcome.rnr_code = syndrome & 0x1F
                return outcome
            if syndrome == SYN_NAK_SEQ:
                if qp.retry_left == 0:
                    return self.to_error(qp, CST_RETRY_EXCEEDED, self.oldest(qp, wqe_of_ctx),
                                         syndrome, qp.una, live_psn, wqe_of_ctx, posted)
                qp.retry_left -= 1
                outcome = self.rewind(qp, live_psn, pmtu, wqe_of_ctx=wqe_of_ctx)
                qp.nak_psn = psn
                return outcome
            code = syndrome & 0x1F
            status = {2: CST_REMOTE_ACCESS, 3: CST_REMOTE_OP}.get(code, CST_REMOTE_INVALID)
            return self.to_error(qp, status, self.oldest(qp, wqe_of_ctx), syndrome, psn, live_psn,
                                 wqe_of_ctx, posted)
        if kind == "rd_err":
            if qp is None or qp.state != QPS_RTS:
                return Outcome("drop", qpn)
            psn = qp.una
            for message in qp.messages:
                if message.wqe_idx == event["wqe_idx"]:
                    psn = message.first
                    break
            return self.to_error(qp, CST_LOCAL_ACCESS, event["wqe_idx"], 0, psn, live_psn,
                                 wqe_of_ctx, posted)
        if kind == "implied":
            if qp is None or qp.state != QPS_RTS or not qp.messages or qp.ignore or qp.rnr_wait:
                return Outcome("drop", qpn)
            return self.implied_error(qp, live_psn, pmtu, wqe_of_ctx, posted)
        if kind == "timeout":
            if qp is None or qp.state != QPS_RTS or not qp.messages or qp.rnr_wait:
                return Outcome("drop", qpn)
            if qp.retry_left == 0:
                return self.to_error(qp, CST_RETRY_EXCEEDED, qp.messages[0].wqe_idx, 0, qp.una,
                                     live_psn, wqe_of_ctx, posted, timeout=True)
            qp.retry_left -= 1
            outcome = self.rewind(qp, live_psn, pmtu, start_replay=True,
                                  wqe_of_ctx=wqe_of_ctx)
            outcome.timeout = True
            return outcome
        if kind == "to_error":
            if qp is None or qp.state == QPS_ERROR:
                return Outcome("drop", qpn)
            return self.to_error(qp, None, None, 0, 0, live_psn, wqe_of_ctx, posted)
        assert kind == "to_reset", kind
        if qp is None:
            return Outcome("drop", qpn)
        discarded = psn_diff(live_psn, qp.una)
        self.credits += discarded
        self.in_use -= len(qp.messages)
        qp.messages = deque()
        qp.una = qp.nxt = live_psn
        qp.state = QPS_RESET
        qp.rnr_wait = False
        qp.nak_psn = None
        qp.replay = qp.ignore = False
        return Outcome("reset", qpn, discarded=discarded)

    @staticmethod
    def oldest(qp, wqe_of_ctx):
        """WQE of the oldest tracked message, or the send state's with nothing tracked."""
        return qp.messages[0].wqe_idx if qp.messages else wqe_of_ctx

    def implied_error(self, qp, live_psn, pmtu, wqe_of_ctx, posted):
        """A sequence error at the expected response: a rewind that starts a replay."""
        if qp.retry_left == 0:
            return self.to_error(qp, CST_RETRY_EXCEEDED, qp.messages[0].wqe_idx, 0, qp.una,
                                 live_psn, wqe_of_ctx, posted)
        qp.retry_left -= 1
        outcome = self.rewind(qp, live_psn, pmtu, start_replay=True,
                              wqe_of_ctx=wqe_of_ctx)
        outcome.implied = True
        return outcome

    def rewind(self, qp, live_psn, pmtu, start_replay=False, wqe_of_ctx=0):
        """Go back to the oldest unacknowledged PSN. The head stays if the rewind lands inside it."""
        replay_write = start_replay or qp.replay
        if replay_write:
            if not qp.replay or psn_diff(live_psn, qp.una) > psn_diff(qp.horizon, qp.una):
                qp.horizon = live_psn
            # a horizon at the rewind PSN leaves nothing to replay
            replay_write = qp.horizon != qp.una
            qp.replay = replay_write
        if start_replay and replay_write:
            qp.ignore = True
        qp.live = qp.una
        rewind = qp.una
        # with nothing tracked the send state already stands at the rewind PSN
        head = qp.messages[0] if qp.messages else Message(wqe_of_ctx, 0, 0, rewind, rewind, 1)
        offset = psn_diff(rewind, head.first)
        self.in_use -= len(qp.messages)
        if offset:
            qp.messages = deque([head])
            qp.tail = (head.wqe_idx, head.op, head.slots, head.first)
            self.in_use += 1
            if head.op == WQE_READ:
                head.last = psn_add(rewind, -1)
                head.done = 0
                qp.nxt = rewind
            else:
                qp.nxt = psn_add(head.last, 1)
        else:
            qp.messages = deque()
            qp.nxt = rewind
        discarded = psn_diff(live_psn, rewind)
        self.credits += discarded
        return Outcome("rewind", qp.qpn, psn=rewind, wqe_idx=head.wqe_idx,
                       msg_ofs=offset << (7 + pmtu), discarded=discarded, kept=bool(offset),
                       rnr_code=None, timeout=False, implied=False,
                       replay=replay_write, horizon=qp.horizon)

    def to_error(self, qp, status, cause_idx, syndrome, psn, live_psn, wqe_of_ctx, posted,
                 timeout=False):
        """Error move: give back every entry and credit, then expect one completion per WQE."""
        oldest = qp.messages[0].wqe_idx if qp.messages else wqe_of_ctx
        discarded = psn_diff(live_psn, qp.una)
        self.credits += discarded
        self.in_use -= len(qp.messages)
        qp.messages = deque()
        qp.una = qp.nxt = live_psn
        qp.state = QPS_ERROR
        qp.rnr_wait = False
        qp.nak_psn = None
        qp.replay = qp.ignore = False
        if status is not None:
            self.errors.append((qp.qpn, status, psn))
        expected = self.completions[qp.qpn]
        index = oldest
        while index != posted[1]:
            op, _ = posted[0][index]
            cause = status is not None and index == cause_idx
            expected.append({"qpn": qp.qpn, "cqn": qp.cqn, "wqe_idx": index, "opcode": op,
                             "status": status if cause else CST_FLUSHED,
                             "syndrome": syndrome if cause else 0})
            index = (index + 1) % (1 << 16)
        return Outcome("error", qp.qpn, status=status, psn=psn, idx=oldest, discarded=discarded,
                       timeout=timeout)

    def rnr_fire(self, qpn):
        qp = self.qps.get(qpn)
        if qp is None or qp.state != QPS_RTS or not qp.rnr_wait:
            return None
        qp.rnr_wait = False
        return bool(qp.messages)

    def retire(self, qp):
        message = qp.messages.popleft()
        self.in_use -= 1
        self.completions[qp.qpn].append(
            {"qpn": qp.qpn, "cqn": qp.cqn, "wqe_idx": message.wqe_idx, "opcode": message.op,
             "status": 0, "syndrome": 0})


# -----------------------------------------------------------------------------
# Bench
# -----------------------------------------------------------------------------


class Channel:
    """Valid/ready source driven from a queue, one record per handshake."""

    def __init__(self, dut, valid, data, ready, layout):
        self.dut = dut
        self.valid = getattr(dut, valid)
        self.data = getattr(dut, data) if data else None
        self.ready = getattr(dut, ready)
        self.layout = layout
        self.queue = deque()
        self.current = None
        self.gap = 0.0
        self.rng = None

    def drive(self):
        if self.current is None and self.queue:
            if self.rng is None or self.rng.random() >= self.gap:
                self.current = self.next_record()
        if self.current is not None:
            self.valid.value = 1
            self.put(self.current)
        else:
            self.valid.value = 0

    def next_record(self):
        return self.queue.popleft()

    def put(self, record):
        self.data.value = pack(self.layout, **record)

    def sample(self):
        if self.current is not None and int(self.valid.value) and int(self.ready.value):
            return {name: self.current.get(name, 0) for name, _ in self.layout}
        return None

    def busy(self):
        return self.current is not None or bool(self.queue)


def read_request(record):
    return record["wqe_op"] == WQE_READ and record["kind"] in (ISS_MESSAGE, ISS_READ, ISS_REPLAY)


class IssueChannel(Channel):
    """Issue records, where a QP waits while its Read gate is set.

    The segmenter sets a QP's gate with every Read request it issues, and the QP
    sends nothing more until the unit clears the gate. Records of other QPs pass
    the waiting ones, while each QP keeps its own order. A hold acknowledgement
    is not a request, so it passes the gate once no record of its QP is ahead.
    """

    def __init__(self, dut):
        super().__init__(dut, "iss_valid", "iss", "iss_ready", ISSUE)
        self.read_gate = True
        self.gated = set()

    def next_record(self):
        waiting = set()
        for index, record in enumerate(self.queue):
            qpn = record["qpn"]
            if qpn in waiting:
                continue
            if qpn not in self.gated or record["kind"] == ISS_HOLD_ACK:
                del self.queue[index]
                return record
            waiting.add(qpn)
        return None

    def issued(self, record):
        if self.read_gate and read_request(record):
            self.gated.add(record["qpn"])

    def cleared(self, qpn):
        self.gated.discard(qpn)


class FireChannel(Channel):
    """Timer fires, driven through the testbench timer's control signals."""

    def __init__(self, dut):
        timer = dut.u_finish.u_notify.u_timer
        super().__init__(timer, "tb_fire_valid", None, "fire_ready", TMR_FIRE)
        self.timer = timer

    def put(self, record):
        self.timer.tb_fire_qpn.value = record["qpn"]
        self.timer.tb_fire_kind.value = record["kind"]


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = TrackingModel()
        self.cfg = Channel(dut, "rtx_cfg_valid", "rtx_cfg", "rtx_cfg_ready", RTX_CFG)
        self.iss = IssueChannel(dut)
        self.ack = Channel(dut, "ack_valid", "ack", "ack_ready", ACK)
        self.rd_err = Channel(dut, "rd_err_valid", "rd_err", "rd_err_ready", RD_ERR)
        self.fires = FireChannel(dut)
        self.flush_recs = Channel(dut, "flush_rec_valid", "flush_rec", "flush_rec_ready",
                                  FLUSH_REC)
        self.channels = [self.cfg, self.iss, self.ack, self.rd_err, self.fires, self.flush_recs]
        self.accepted = {name: deque() for name in ("cfg", "iss", "ack", "rd_err", "fire")}
        for channel in self.channels:
            channel.rng = self.rng
        self.requesters = {}
        self.cmpl_ready_rate = 1.0
        self.cycle = 0
        self.pending = None
        self.got = {}
        self.credits = 0
        self.credit_pulses = 0
        self.on_issue = None
        self.on_cycle = None
        self.on_outcome = None
        self.walk_waits = 0
        self.contexts = {}          # QP context words of the QP context store model
        self.qpc_reads = deque()    # [cycles left, qpn]
        self.qpc_writes = []
        self.flushes = []
        self.holds = []             # (qpn, set) in order
        self.held = set()
        self.hold_delay = (0, 12)
        self.hold_pending = []      # [cycles left, qpn]
        self.flush_wait = 0
        self.stats = {name: 0 for name, _ in STAT_EV}
        self.err_events = []
        self.pmtu = {}
        self.rewinds = []           # (qpn, rewind tuple or None) of every finished NAK or timeout
        self.outcomes = []          # every finished recovery
        self.expected = None        # recovery under way: (outcome, marks, context)
        self.blocks = []            # (qpn, set, read)
        self.blocked = set()
        self.timer_cmds = []        # (qpn, op, code)
        self.timers = {}            # qpn -> (op, code) of the armed deadline
        self.ack_entries = []       # (cycle, qpn) of every ACK record entering the walk stage
        self.discards = []          # read errors a context write or reset drops in the next cycle

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        for channel in self.channels:
            channel.valid.value = 0
        dut.cmpl_ready.value = 0
        dut.cq_stall.value = 0
        dut.glb_cfg.value = 0
        dut.qpc_req_ready.value = 0
        dut.qpc_rsp_valid.value = 0
        dut.qpc_rsp.value = 0
        dut.flush_ready.value = 0
        dut.flush_rec.value = 0
        dut.u_finish.u_notify.u_timer.tb_cmd_ready.value = 1
        dut.u_finish.u_notify.u_timer.tb_fire_qpn.value = 0
        dut.u_finish.u_notify.u_timer.tb_fire_kind.value = 0
        dut.u_finish.u_notify.u_timer.tb_active.value = 0
        cocotb.start_soon(Clock(dut.clk, PERIOD_PS, unit="ps").start(start_high=False))
        await self.reset(4)

    async def reset(self, cycles):
        """Reset with every input valid, then release with the first records ready."""
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.rst_n.value = 0
        for channel in self.channels:
            channel.valid.value = 1
        for _ in range(cycles):
            await ReadOnly()
            for name in ("rtx_cfg_ready", "iss_ready", "ack_ready", "rd_err_ready",
                         "flush_rec_ready", "cmpl_valid", "credit_ret_valid", "block_valid"):
                assert int(getattr(dut, name).value) == 0, f"{name} high during reset"
            timer = dut.u_finish.u_notify.u_timer
            assert int(timer.fire_ready.value) == 0, "fire_ready high during reset"
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        self.pending = None
        for channel in self.channels:
            channel.current = None
        for queue in self.accepted.values():
            queue.clear()
        self.discards = []
        self.qpc_reads.clear()
        self.hold_pending = []
        self.held.clear()
        self.blocked.clear()
        self.iss.gated.clear()
        self.timers.clear()
        self.expected = None
        self.drive()

    def drive(self):
        dut = self.dut
        for channel in self.channels:
            channel.drive()
        dut.cmpl_ready.value = int(self.rng.random() < self.cmpl_ready_rate)

        # QP context store: reads answer in three to six cycles, in order
        dut.qpc_req_ready.value = int(self.rng.random() < 0.6)
        dut.qpc_rsp_valid.value = 0
        if self.qpc_reads:
            for read in self.qpc_reads:
                read[0] -= 1
            if self.qpc_reads[0][0] <= 0:
                qpn = self.qpc_reads.popleft()[1]
                dut.qpc_rsp_valid.value = 1
                dut.qpc_rsp.value = pack(QPC_RSP, qpn=qpn, rdata=self.contexts.get(qpn, 0))

        # prefetch flush, taken after a few cycles
        self.flush_wait = max(0, self.flush_wait - 1)
        dut.flush_ready.value = int(self.flush_wait == 0 and self.rng.random() < 0.5)

        # the scheduler acknowledges a hold behind the issue records already queued
        for hold in self.hold_pending:
            hold[0] -= 1
        for hold in [h for h in self.hold_pending if h[0] <= 0]:
            self.hold_pending.remove(hold)
            self.iss.queue.append({"kind": ISS_HOLD_ACK, "qpn": hold[1]})

    def sample(self):
        dut = self.dut
        taken = {
            "cfg": self.cfg.sample(),
            "iss": self.iss.sample(),
            "ack": self.ack.sample(),
            "rd_err": self.rd_err.sample(),
            "fire": self.fires.sample(),
            "flush_rec": self.flush_recs.sample(),
        }
        picks = {name: int(probe(dut, name).value) for name in PICKS}
        picks["err_locked"] = int(dut.u_pick.u_select.err_locked.value)
        picks["err_pick"] = int(dut.u_pick.u_select.u_errors.pick_qpn.value)
        cmpl = None
        if int(dut.cmpl_valid.value) and int(dut.cmpl_ready.value):
            cmpl = unpack(CMPL, int(dut.cmpl.value))
        credit = int(dut.credit_ret.value) if int(dut.credit_ret_valid.value) else None
        recovery = {"hold": None, "qpc": None, "flush": None, "block": None, "timer": None}
        if int(dut.hold_valid.value):
            recovery["hold"] = unpack(HOLD, int(dut.hold.value))
        if int(dut.qpc_req_valid.value) and int(dut.qpc_req_ready.value):
            recovery["qpc"] = unpack(QPC_REQ, int(dut.qpc_req.value))
        if int(dut.flush_valid.value) and int(dut.flush_ready.value):
            recovery["flush"] = unpack(FLUSH, int(dut.flush.value))
        if int(dut.block_valid.value):
            recovery["block"] = (int(dut.block_qpn.value), int(dut.block_set.value),
                                 int(dut.block_read.value))
        timer = dut.u_finish.u_notify.u_timer
        if int(timer.cmd_valid.value) and int(timer.cmd_ready.value):
            recovery["timer"] = unpack(TMR_CMD, int(timer.cmd.value))
        stat = unpack(STAT_EV, int(dut.stat_ev.value))
        return taken, picks, cmpl, credit, recovery, stat

    def commit(self, sample):
        if sample is None:
            return
        taken, picks, cmpl, credit, recovery, stat = sample
        model = self.model

        hold = recovery["hold"]
        if hold:
            self.holds.append((hold["qpn"], hold["set"]))
            if hold["set"]:
                assert hold["qpn"] not in self.held, f"QP {hold['qpn']} held twice"
                self.held.add(hold["qpn"])
                self.hold_pending.append([self.rng.randint(*self.hold_delay), hold["qpn"]])
            else:
                assert hold["qpn"] in self.held, f"QP {hold['qpn']} released but not held"
                self.held.discard(hold["qpn"])
                self.recovery_done(hold["qpn"])
        request = recovery["qpc"]
        if request:
            assert request["qpn"] in self.held, f"QP context access to unheld QP {request['qpn']}"
            if request["op"] == QPC_READ:
                self.qpc_reads.append([self.rng.randint(3, 6), request["qpn"]])
            else:
                assert request["op"] == QPC_WRITE, f"QP context operation {request['op']}"
                self.contexts[request["qpn"]] = request["wdata"]
                self.qpc_writes.append((request["qpn"], request["wdata"]))
        if recovery["flush"]:
            flush = recovery["flush"]
            assert flush["qpn"] in self.held, f"flush of unheld QP {flush['qpn']}"
            self.flushes.append((flush["qpn"], flush["idx"], flush["mode"]))
            self.flush_wait = self.rng.randint(1, 6)
            if flush["mode"] == FLUSH_ERROR:
                self.prefetch_flush(flush["qpn"], flush["idx"])
        if recovery["block"]:
            qpn, block_set, read = recovery["block"]
            self.blocks.append(recovery["block"])
            if read and not block_set:
                self.iss.cleared(qpn)
            if not read:
                if block_set:
                    self.blocked.add(qpn)
                else:
                    self.blocked.discard(qpn)
        if recovery["timer"]:
            command = recovery["timer"]
            self.timer_cmds.append((command["qpn"], command["op"], command["code"]))
            if command["op"] == TMR_DISARM:
                self.timers.pop(command["qpn"], None)
            else:
                self.timers[command["qpn"]] = (command["op"], command["code"])
        for name, value in stat.items():
            self.stats[name] += value
        if stat["err_valid"]:
            self.err_events.append((stat["err_qpn"], stat["err_cause"], stat["err_psn"]))

        # records apply in the order the design picks them
        if picks["take_cfg"]:
            record = self.accepted["cfg"].popleft()
            assert not (record["modify"] and record["state"] in (QPS_ERROR, QPS_RESET))
            model.config(record["qpn"], record["cqn"], record["psn"], record["state"],
                         record["modify"], record["retry_cnt"], record["rnr_retry"],
                         record["timeout"])
            self.pmtu.setdefault(record["qpn"], record["pmtu"])
            if not record["modify"]:
                # the QP context starts where the configuration puts the send state
                requester = self.requesters.get(record["qpn"])
                word = self.contexts.get(record["qpn"], 0x5A5A << 300 | 0x33 << 100)
                word = field_set(word, SEND_PSN, record["psn"])
                self.contexts[record["qpn"]] = field_set(
                    word, SEND_WQE, requester.ring_start if requester else 0)
        if picks["take_append"] or picks["take_extend"] or picks["take_live"] or picks["take_other"]:
            record = self.accepted["iss"].popleft()
            model.issue(record["kind"], record["qpn"], record["wqe_idx"], record["slots"],
                        record["wqe_op"], record["first_psn"], record["last_psn"], record["done"])
            if record["kind"] != ISS_HOLD_ACK:
                self.checked_in(record)
            if self.on_issue:
                self.on_issue(record)
        # An ACK record applies once it enters the walk stage. Before that it can
        # still be cancelled behind a NAK or an implied sequence error, and
        # picked again.
        if picks["enter_ack"] or picks["take_junk"]:
            record = self.accepted["ack"].popleft()
            if picks["enter_ack"]:
                self.ack_entries.append((self.cycle, record["qpn"]))
            is_nak = not record["is_rd_rsp"] and record["syndrome"] >> 5 != 0
            if picks["take_junk"]:
                model.naks += 1
            elif is_nak:
                if model.nak_check(record["qpn"], record["psn"], record["syndrome"]):
                    self.nak_dropped(record["qpn"])
                else:
                    self.accepted["ack"].appendleft(record)
            elif model.ack(record["qpn"], record["psn"], record["syndrome"],
                           bool(record["is_rd_rsp"])):
                # it passed a missing Read response and waits for its QP's hold
                self.accepted["ack"].appendleft(record)
        if picks["take_fire"]:
            record = self.accepted["fire"].popleft()
            assert record["kind"] == TMR_RNR
            model.rnr_fire(record["qpn"])
        if picks["take_rec"]:
            self.recovery_taken(picks)

        # A context write or reset drops the QP's pending read error in the next
        # cycle, unless that error's move has started.
        for record in self.discards:
            if not (picks["err_locked"] and picks["err_pick"] == record["qpn"]):
                self.accepted["rd_err"].remove(record)
        self.discards = []
        if taken["cfg"] and (not taken["cfg"]["modify"] or taken["cfg"]["state"] == QPS_RESET):
            self.discards = [r for r in self.accepted["rd_err"] if r["qpn"] == taken["cfg"]["qpn"]]

        # a second read error of a QP with one pending is dropped
        if taken["rd_err"] and any(r["qpn"] == taken["rd_err"]["qpn"] and r not in self.discards
                                   for r in self.accepted["rd_err"]):
            self.rd_err.current = None
            taken["rd_err"] = None
        # the Read gate closes after any clear seen in the same cycle
        if taken["iss"]:
            self.iss.issued(taken["iss"])
        for name in ("cfg", "iss", "ack", "rd_err", "fire"):
            if taken[name]:
                self.accepted[name].append(taken[name])
                channel = {"rd_err": self.rd_err, "fire": self.fires}.get(name) or getattr(self, name)
                channel.current = None
                if name == "fire" and self.timers.get(taken[name]["qpn"], (None,))[0] == taken[name]["kind"]:
                    self.timers.pop(taken[name]["qpn"])
        if taken["flush_rec"]:
            self.flush_recs.current = None

        if cmpl is not None:
            expected = model.completions.get(cmpl["qpn"])
            assert expected, f"cycle {self.cycle}: unexpected completion {cmpl}"
            want = expected.popleft()
            assert cmpl == want, f"cycle {self.cycle}: completion {cmpl}, expected {want}"
            self.got[cmpl["qpn"]] = self.got.get(cmpl["qpn"], 0) + 1
        if credit is not None:
            assert 0 < credit <= CREDITS, f"credit return of {credit}"
            self.credits += credit
            self.credit_pulses += 1

    def checked_in(self, record):
        """The segmenter left the send state behind the record in the QP context."""
        qpn = record["qpn"]
        word = self.contexts.get(qpn, 0x5A5A << 300 | 0x33 << 100 | qpn)
        first, last = record["first_psn"], record["last_psn"]
        done = record["done"]
        if record["kind"] == ISS_MESSAGE and record["wqe_op"] != WQE_READ:
            # the record of a Send or Write checks in behind its first packet
            done = int(first == last)
            last = first
        word = field_set(word, SEND_PSN, psn_add(last, 1))
        next_wqe = (record["wqe_idx"] + done) % (1 << 16)
        self.contexts[qpn] = field_set(word, SEND_WQE, next_wqe)

    def prefetch_flush(self, qpn, idx):
        """The prefetch unit in flush mode: one flush record per posted WQE from idx."""
        requester = self.requesters.get(qpn)
        while requester and idx != requester.wqe_idx:
            op, slots = requester.wqes[idx]
            self.flush_recs.queue.append({"qpn": qpn, "wqe_idx": idx, "slots": slots,
                                          "wqe_op": op})
            idx = (idx + 1) % (1 << 16)

    def recovery_taken(self, picks):
        """The design starts a recovery on its held QP: apply it to the model."""
        if picks["rec_nak"]:
            record = self.accepted["ack"].popleft()
            event = {"kind": "implied" if picks["ack_implied"] else "nak", "qpn": record["qpn"],
                     "psn": record["psn"], "syndrome": record["syndrome"]}
        elif picks["rec_err"]:
            # the order of error moves across QPs is free, so follow the design's choice
            held = int(self.dut.u_pick.u_select.hold_qpn.value)
            record = next((r for r in self.accepted["rd_err"] if r["qpn"] == held), None)
            assert record, f"cycle {self.cycle}: error move of QP {held} with no read error pending"
            self.accepted["rd_err"].remove(record)
            event = {"kind": "rd_err", "qpn": record["qpn"], "wqe_idx": record["wqe_idx"]}
        elif picks["rec_fire"]:
            record = self.accepted["fire"].popleft()
            assert record["kind"] == TMR_ACK
            event = {"kind": "timeout", "qpn": record["qpn"]}
        else:
            record = self.accepted["cfg"].popleft()
            event = {"kind": "to_error" if record["state"] == QPS_ERROR else "to_reset",
                     "qpn": record["qpn"]}
        qpn = event["qpn"]
        context = self.contexts.get(qpn, 0)
        requester = self.requesters.get(qpn)
        posted = (requester.wqes, requester.wqe_idx) if requester else ({}, 0)
        outcome = self.model.recover(event, context, field_get(context, SEND_PSN),
                                     field_get(context, SEND_WQE), self.pmtu.get(qpn, 1), posted)
        marks = (len(self.qpc_writes), len(self.flushes), len(self.blocks), len(self.timer_cmds))
        self.expected = (outcome, marks, context)

    def nak_dropped(self, qpn):
        """A NAK dropped by its check on the ACK path, with no hold."""
        outcome = Outcome("drop", qpn)
        self.outcomes.append(outcome)
        if self.on_outcome:
            self.on_outcome(outcome)
        self.rewinds.append((qpn, None))

    def recovery_done(self, qpn):
        assert self.expected and self.expected[0].qpn == qpn, "release with no recovery"
        outcome, marks, context = self.expected
        self.expected = None
        self.outcomes.append(outcome)
        if self.on_outcome:
            self.on_outcome(outcome)
        writes = self.qpc_writes[marks[0]:]
        flushes = self.flushes[marks[1]:]
        blocks = [b for b in self.blocks[marks[2]:] if b[0] == qpn]
        timers = [t for t in self.timer_cmds[marks[3]:] if t[0] == qpn]
        result = None
        if outcome.kind == "rewind":
            result = (outcome.psn, outcome.wqe_idx, outcome.msg_ofs, outcome.discarded)
        if outcome.kind != "error" or not outcome.timeout:
            self.rewinds.append((qpn, result))
        if outcome.kind == "drop":
            assert not writes and not flushes, f"dropped recovery of QP {qpn} acted"
            return
        timeout = self.model.qps[qpn].timeout
        if outcome.kind == "rewind":
            assert len(writes) == 1, "rewind without one QP context write"
            assert len(flushes) == 1, "rewind without one flush"
            want = context
            for place, value in ((SEND_PSN, outcome.psn), (SEND_WQE, outcome.wqe_idx),
                                 (SEND_MSG_OFS, outcome.msg_ofs), (SEND_SGE_IDX, 0),
                                 (SEND_SGE_OFS, outcome.msg_ofs)):
                want = field_set(want, place, value)
            if outcome.replay:
                want = field_set(field_set(want, SEND_REPLAY, 1), SEND_HORIZON, outcome.horizon)
            got = writes[0][1]
            assert got == want, (
                f"QP {qpn} rewound to psn {field_get(got, SEND_PSN)} wqe {field_get(got, SEND_WQE)} "
                f"ofs {field_get(got, SEND_MSG_OFS)}, expected {outcome.psn} {outcome.wqe_idx} "
                f"{outcome.msg_ofs}")
            assert flushes[0] == (qpn, outcome.wqe_idx, FLUSH_REWIND), f"flush {flushes[0]}"
            if outcome.rnr_code is not None:
                assert blocks == [(qpn, 0, 1), (qpn, 1, 0)], f"RNR blocks {blocks}"
                assert timers == [(qpn, TMR_RNR, outcome.rnr_code)], f"RNR timers {timers}"
            else:
                assert blocks == [(qpn, 0, 1)], f"rewind blocks {blocks}"
                want_timer = (qpn, TMR_ACK, timeout) if outcome.kept else (qpn, TMR_DISARM, 0)
                assert timers == [want_timer], f"rewind timers {timers}, expected {want_timer}"
            return
        want_state = QPS_ERROR if outcome.kind == "error" else QPS_RESET
        assert len(writes) == 1, f"{outcome.kind} move without one QP context write"
        want = field_set(field_set(context, STATE, want_state), SEND_REPLAY, 0)
        assert writes[0][1] == want, f"{outcome.kind} move wrote more than the state"
        if outcome.kind == "error":
            assert flushes == [(qpn, outcome.idx, FLUSH_ERROR)], f"error flush {flushes}"
            assert blocks == [(qpn, 0, 1), (qpn, 1, 0)], f"error blocks {blocks}"
        else:
            assert len(flushes) == 1 and flushes[0][2] == FLUSH_RESET, f"reset flush {flushes}"
            assert blocks == [(qpn, 0, 1), (qpn, 0, 0)], f"reset blocks {blocks}"
        assert timers == [(qpn, TMR_DISARM, 0)], f"move timers {timers}"
        assert self.model.qps[qpn].state == want_state

    async def run(self, cycles, stop=None):
        dut = self.dut
        for _ in range(cycles):
            await RisingEdge(dut.clk)
            self.cycle += 1
            self.commit(self.pending)
            if self.on_cycle:
                self.on_cycle()
            self.drive()
            await ReadOnly()
            self.pending = self.sample()
            self.walk_waits += int(self.dut.u_decide.u_walk.pend_valid.value)
            if stop and stop():
                return True
        return False

    def quiet(self):
        return (
            not int(self.dut.active.value)
            and not any(channel.busy() for channel in self.channels)
            and not self.hold_pending
            and all(not queue for queue in self.model.completions.values())
        )

    async def drain(self, limit=20000):
        done = await self.run(limit, stop=self.quiet)
        assert done, "records or completions still pending"
        await self.run(8)
        assert self.model.credits == self.credits, (
            f"credits returned {self.credits}, model {self.model.credits}")
        self.check_timers_and_blocks()

    def check_timers_and_blocks(self):
        """Quiet state: one ACK deadline per QP with entries, RNR waits and errors blocked."""
        for qpn, qp in self.model.qps.items():
            timer = self.timers.get(qpn)
            if qp.state == QPS_RTS and qp.rnr_wait:
                assert timer and timer[0] == TMR_RNR, f"QP {qpn} waits with timer {timer}"
                assert qpn in self.blocked, f"QP {qpn} waits unblocked"
            elif qp.state == QPS_RTS and qp.messages:
                assert timer == (TMR_ACK, qp.timeout), f"QP {qpn} has entries, timer {timer}"
                assert qpn not in self.blocked, f"QP {qpn} blocked"
            elif qp.state in (QPS_RTS, QPS_ERROR, QPS_RESET):
                assert timer is None, f"QP {qpn} in state {qp.state} with timer {timer}"
                assert (qpn in self.blocked) == (qp.state == QPS_ERROR), (
                    f"QP {qpn} in state {qp.state}, blocked {qpn in self.blocked}")

    async def wait_idle(self, limit=40):
        for index in range(limit):
            await self.run(1)
            if not int(self.dut.active.value):
                return index
        raise AssertionError("active still high")

    def counters(self):
        dut = self.dut
        return {
            "drop": int(dut.u_finish.u_notify.cnt_drop.value),
            "nak": int(dut.u_finish.u_notify.cnt_nak.value),
            "implied": int(dut.u_finish.u_notify.cnt_implied.value),
            "rd_err": int(dut.u_finish.u_notify.cnt_rd_err.value),
        }

    def fire(self, qpn, kind=TMR_ACK):
        """The timer fires for the QP, as the real timer would once its deadline passed."""
        self.fires.queue.append({"qpn": qpn, "kind": kind})


# -----------------------------------------------------------------------------
# Requester and peer models
# -----------------------------------------------------------------------------


class Requester:
    """Issue records of a QP's messages, as the segmenter sends them."""

    def __init__(self, bench, qpn, cqn, psn, ring_start=0):
        self.bench = bench
        self.qpn = qpn
        self.cqn = cqn
        self.psn = psn
        self.start = psn
        self.wqe_idx = ring_start
        self.ring_start = ring_start
        self.sent = psn             # one past the newest PSN the peer may acknowledge
        self.acked = psn            # peer's view of the oldest unacknowledged PSN
        self.reads = deque()        # (first, last) response ranges, in order
        self.ranges = deque()       # (first, last, is_read) of every record, in order
        self.wqes = {}              # ring index -> (opcode, slots) of every posted WQE
        self.timeout = 14
        self.retry_cnt = 7
        self.rnr_retry = 7
        self.max_rd = 0
        bench.requesters[qpn] = self

    def configure(self, state=QPS_RTS):
        self.bench.cfg.queue.append(
            {"qpn": self.qpn, "cqn": self.cqn, "pmtu": 1, "timeout": self.timeout,
             "retry_cnt": self.retry_cnt, "rnr_retry": self.rnr_retry, "max_rd": self.max_rd,
             "psn": self.psn, "state": state})

    def modify(self, state):
        self.bench.cfg.queue.append({"modify": 1, "qpn": self.qpn, "cqn": self.cqn, "pmtu": 1,
                                     "psn": self.psn, "state": state})

    def message(self, op, packets, requests=1):
        """Queue one WQE: Send or Write of n packets, or a Read of n responses in requests."""
        rng = self.bench.rng
        slots = rng.randint(1, 4)
        self.wqes[self.wqe_idx] = (op, slots)
        if op != WQE_READ:
            record = {"kind": ISS_MESSAGE, "qpn": self.qpn, "wqe_idx": self.wqe_idx,
                      "slots": slots, "wqe_op": op, "first_psn": self.psn,
                      "last_psn": psn_add(self.psn, packets - 1), "done": 1}
            self.bench.iss.queue.append(record)
            # every packet after the first brings a live record
            for index in range(1, packets):
                packet = psn_add(self.psn, index)
                self.bench.iss.queue.append(dict(record, kind=ISS_REPLAY, first_psn=packet,
                                                 last_psn=packet, done=int(index == packets - 1)))
            self.psn = psn_add(self.psn, packets)
        else:
            cuts = sorted(rng.sample(range(1, packets), requests - 1)) if requests > 1 else []
            sizes = [b - a for a, b in zip([0] + cuts, cuts + [packets])]
            for index, size in enumerate(sizes):
                self.bench.iss.queue.append(
                    {"kind": ISS_MESSAGE if index == 0 else ISS_READ, "qpn": self.qpn,
                     "wqe_idx": self.wqe_idx, "slots": slots, "wqe_op": op,
                     "first_psn": self.psn, "last_psn": psn_add(self.psn, size - 1),
                     "done": int(index == len(sizes) - 1)})
                self.psn = psn_add(self.psn, size)
        self.wqe_idx = (self.wqe_idx + 1) % (1 << 16)

    def messages(self, plan):
        """Queue the (op, packets) WQEs of plan. Returns (op, first PSN, last PSN, slots) of each."""
        wqes = []
        for op, packets in plan:
            first = self.psn
            self.message(op, packets)
            wqes.append((op, first, psn_add(first, packets - 1), self.bench.iss.queue[-1]["slots"]))
        return wqes

    def issued(self, record):
        """The record has reached the design, so its PSNs may be answered."""
        first, last = record["first_psn"], record["last_psn"]
        is_read = record["wqe_op"] == WQE_READ
        if not is_read:
            if record["kind"] == ISS_MESSAGE:
                last = first
            elif self.ranges and not self.ranges[-1][2] and psn_add(self.ranges[-1][1], 1) == first:
                # a live record extends its message's range
                self.ranges[-1] = (self.ranges[-1][0], last, False)
                self.sent = psn_add(last, 1)
                return
        self.ranges.append((first, last, is_read))
        self.sent = psn_add(last, 1)


class Peer:
    """Responder side: coalesced ACKs, Read responses in order, duplicates and stale ACKs."""

    def __init__(self, bench, requesters, ack_rate=0.3, dup_rate=0.05, swap_rate=0.05):
        self.bench = bench
        self.rng = bench.rng
        self.swap_rate = swap_rate
        self.requesters = {r.qpn: r for r in requesters}
        self.ack_rate = ack_rate
        self.dup_rate = dup_rate
        self.expected = {r.qpn: r.acked for r in requesters}  # next PSN the responder executes
        bench.on_issue = self.issued

    def issued(self, record):
        requester = self.requesters.get(record["qpn"])
        if requester and record["kind"] != ISS_HOLD_ACK:
            requester.issued(record)

    def tick(self):
        bench = self.bench
        rng = self.rng
        if len(bench.ack.queue) > 2 or rng.random() >= self.ack_rate:
            return
        requester = rng.choice(list(self.requesters.values()))
        qpn = requester.qpn
        if not requester.ranges:
            if rng.random() < self.dup_rate:
                bench.ack.queue.append({"qpn": qpn, "psn": psn_add(requester.acked, -1)})
            return
        first, last, is_read = requester.ranges[0]
        position = self.expected[qpn]
        if is_read:
            # one response per record, in order, now and then overtaken by the next one
            if rng.random() < self.swap_rate and psn_diff(last, position) > 0:
                bench.ack.queue.append({"qpn": qpn, "psn": psn_add(position, 1), "is_rd_rsp": 1})
            response = {"qpn": qpn, "psn": position, "is_rd_rsp": 1, "bth_opcode": 0x0D}
            bench.ack.queue.append(response)
            if rng.random() < self.dup_rate:
                bench.ack.queue.append(dict(response))
            position = psn_add(position, 1)
        else:
            # coalesce over the Send and Write records ahead, up to a random point
            index = 0
            while (rng.random() < 0.5 and index + 1 < len(requester.ranges)
                   and not requester.ranges[index + 1][2]):
                index += 1
            end = requester.ranges[index][1]
            if rng.random() < 0.3:
                end = psn_add(position, rng.randint(0, psn_diff(end, position)))
            bench.ack.queue.append({"qpn": qpn, "psn": end})
            if rng.random() < self.dup_rate:
                bench.ack.queue.append({"qpn": qpn, "psn": end})
            position = psn_add(end, 1)
        requester.acked = position
        self.expected[qpn] = position
        while requester.ranges:
            first, last, _ = requester.ranges[0]
            if psn_diff(position, first) <= psn_diff(last, first):
                break
            requester.ranges.popleft()

    def settled(self):
        return all(not r.ranges for r in self.requesters.values())


def random_messages(requester, count, max_packets=12):
    rng = requester.bench.rng
    for _ in range(count):
        op = rng.choice((WQE_SEND, WQE_WRITE, WQE_READ))
        packets = rng.randint(1, max_packets)
        requests = rng.randint(1, min(3, packets)) if op == WQE_READ else 1
        requester.message(op, packets, requests)


async def run_traffic(bench, peer, cycles):
    for _ in range(cycles):
        peer.tick()
        await bench.run(1)


async def settle(bench, peer, limit=50000):
    for _ in range(limit):
        if peer.settled() and bench.quiet():
            break
        peer.tick()
        await bench.run(1)
    assert peer.settled(), "peer still has unacknowledged records"
    await bench.drain()


def check_all_completed(bench, requesters):
    for requester in requesters:
        completed = bench.got.get(requester.qpn, 0)
        posted = psn_diff(requester.wqe_idx, 0)
        assert completed == posted, f"QP {requester.qpn}: {completed} completions, {posted} posted"


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------


async def restart_with_send(bench, requester, psn, cycles):
    """Configure the QP again at a new PSN, send one Send and check that its ACK completes it."""
    requester.psn = psn
    requester.configure()
    await bench.run(5)
    requester.message(WQE_SEND, 1)
    await bench.run(cycles)
    bench.ack.queue.append({"qpn": requester.qpn, "psn": psn})
    await bench.drain(400)
    assert bench.got.get(requester.qpn, 0) == 1


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_coalesced_random(dut):
    """Random messages on eight QPs, coalesced ACKs, Read responses, duplicates."""
    bench = Bench(dut, 21)
    await bench.start()
    requesters = [Requester(bench, qpn, qpn % 32, (qpn * 0x10101 + 0xFFFF00) % PSN_MOD)
                  for qpn in (0, 1, 7, 100, 511, 512, 900, 1023)]
    for requester in requesters:
        requester.configure()
    await bench.run(10)
    for requester in requesters:
        random_messages(requester, 60)
    # responses stay in order, because an overtaken one would start a replay
    peer = Peer(bench, requesters, swap_rate=0.0)
    bench.iss.gap = 0.3
    bench.cmpl_ready_rate = 0.7
    await run_traffic(bench, peer, 4000)
    await settle(bench, peer)
    check_all_completed(bench, requesters)
    counters = bench.counters()
    dut._log.info("credits %d in %d returns, counters %s, model drops %d implied %d",
                  bench.credits, bench.credit_pulses, counters, bench.model.drops,
                  bench.model.implied)
    assert counters["drop"] == bench.model.drops
    assert counters["implied"] == bench.model.implied
    assert bench.model.drops > 5, "no duplicate or stale ACK was exercised"
    total = sum(psn_diff(r.psn, r.start) for r in requesters)
    assert bench.credits == total, f"credits returned {bench.credits}, issued {total}"
    idle = await bench.wait_idle()
    dut._log.info("idle %d cycles after the last record", idle)


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_read_retirement(dut):
    """A Read completes only with its last response, and an ACK past a missing one is an implied
    sequence error that starts a replay."""
    bench = Bench(dut, 22)
    await bench.start()
    qp = Requester(bench, 5, 3, 100)
    qp.configure()
    await bench.run(5)

    # Read 100..103, Write 104, Send 105..106
    qp.message(WQE_READ, 4)
    qp.message(WQE_WRITE, 1)
    qp.message(WQE_SEND, 2)
    await bench.run(20)

    # responses 100..102 then an ACK of 104: the response at 103 is missing, so the QP goes
    # back to 103 and replays up to 107
    for psn in (100, 101, 102):
        bench.ack.queue.append({"qpn": 5, "psn": psn, "is_rd_rsp": 1})
    bench.ack.queue.append({"qpn": 5, "psn": 104})
    await bench.drain(400)
    assert bench.got.get(5, 0) == 0, "Read completed without its last response"
    assert bench.counters()["implied"] == 1
    outcome = bench.outcomes[-1]
    assert outcome.kind == "rewind" and outcome.implied and outcome.psn == 103
    assert outcome.replay and outcome.horizon == 107
    assert bench.credits == 3 + 4 and bench.stats["nak_seq"] == 1

    # the segmenter asks for the missing response alone, then sends the rest again
    bench.iss.queue.extend([
        {"kind": ISS_REPLAY, "qpn": 5, "wqe_idx": 0, "slots": qp.wqes[0][1], "wqe_op": WQE_READ,
         "first_psn": 103, "last_psn": 103, "done": 1},
        {"kind": ISS_MESSAGE, "qpn": 5, "wqe_idx": 1, "slots": qp.wqes[1][1],
         "wqe_op": WQE_WRITE, "first_psn": 104, "last_psn": 104, "done": 1},
        {"kind": ISS_MESSAGE, "qpn": 5, "wqe_idx": 2, "slots": qp.wqes[2][1],
         "wqe_op": WQE_SEND, "first_psn": 105, "last_psn": 106, "done": 1}])
    await bench.drain(400)

    # while it waits for 103, a response past it and an ACK past the live PSN change nothing
    bench.ack.queue.append({"qpn": 5, "psn": 104, "is_rd_rsp": 1})
    await bench.drain(400)
    assert bench.counters()["implied"] == 2 and len(bench.outcomes) == 1

    # the missing response, then an ACK of 106 cut back to the live PSN 106
    bench.ack.queue.append({"qpn": 5, "psn": 103, "is_rd_rsp": 1})
    await bench.drain(400)
    assert bench.got.get(5, 0) == 1
    bench.ack.queue.append({"qpn": 5, "psn": 106})
    await bench.drain(400)
    assert bench.got.get(5, 0) == 2 and bench.model.qps[5].replay
    bench.iss.queue.append({"kind": ISS_REPLAY, "qpn": 5, "wqe_idx": 2, "slots": qp.wqes[2][1],
                            "wqe_op": WQE_SEND, "first_psn": 106, "last_psn": 106, "done": 1})
    await bench.drain(400)
    bench.ack.queue.append({"qpn": 5, "psn": 106})
    await bench.drain(400)
    assert bench.got.get(5, 0) == 3 and not bench.model.qps[5].replay
    assert bench.credits == 7 + 4

    # a later Read's first response acknowledges the Write before it
    qp.message(WQE_WRITE, 3)
    qp.message(WQE_READ, 2)
    await bench.run(20)
    bench.ack.queue.append({"qpn": 5, "psn": 110, "is_rd_rsp": 1})
    await bench.drain(400)
    assert bench.got.get(5, 0) == 4
    bench.ack.queue.append({"qpn": 5, "psn": 111, "is_rd_rsp": 1})
    await bench.drain(400)
    assert bench.got.get(5, 0) == 5

    # a Read split over three requests completes once, after the last one
    qp.message(WQE_READ, 9, requests=3)
    await bench.run(20)
    for psn in range(112, 121):
        bench.ack.queue.append({"qpn": 5, "psn": psn, "is_rd_rsp": 1})
    await bench.drain(400)
    assert bench.got.get(5, 0) == 6
    assert bench.credits == 7 + 4 + 3 + 2 + 9


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_implied_nak_counts(dut):
    """An RNR NAK and a sequence error NAK that pass a missing Read response each count once, in
    nak_seq, as the implied sequence error they raise."""
    bench = Bench(dut, 23)
    await bench.start()
    qps = [Requester(bench, qpn, 3, 100 * qpn) for qpn in (6, 7)]
    for qp in qps:
        qp.configure()
    await bench.run(5)
    for qp in qps:
        qp.message(WQE_READ, 4)
        qp.message(WQE_SEND, 2)
    await bench.run(20)

    for qp, syndrome in zip(qps, (SYN_RNR | 14, SYN_NAK_SEQ)):
        base = 100 * qp.qpn
        for psn in (base, base + 1, base + 2):
            bench.ack.queue.append({"qpn": qp.qpn, "psn": psn, "is_rd_rsp": 1})
        bench.ack.queue.append({"qpn": qp.qpn, "psn": base + 4, "syndrome": syndrome})
        await bench.drain(600)
        outcome = bench.outcomes[-1]
        assert outcome.kind == "rewind" and outcome.implied and outcome.psn == base + 3
    assert bench.stats["nak_seq"] == 2
    assert bench.stats["nak_rnr"] == 0 and bench.stats["rnr_wait"] == 0


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_drops(dut):
    """Duplicate, stale and out-of-window records, read errors and non-RTS QPs."""
    bench = Bench(dut, 23)
    await bench.start()
    live = Requester(bench, 9, 1, PSN_MOD - 3)
    idle = Requester(bench, 10, 2, 500)
    live.configure()
    idle.configure(state=QPS_INIT)
    await bench.run(5)

    # messages across the PSN wrap
    live.message(WQE_SEND, 2)
    live.message(WQE_WRITE, 4)
    await bench.run(20)
    records = [
        {"qpn": 9, "psn": PSN_MOD - 4},           # before the window
        {"qpn": 9, "psn": 3},                      # past the newest PSN
        {"qpn": 9, "psn": PSN_MOD - 2},           # first message
        {"qpn": 9, "psn": PSN_MOD - 2},           # duplicate
        {"qpn": 9, "psn": 0},                      # part of the Write, across the wrap
        {"qpn": 9, "psn": PSN_MOD - 1},           # stale
        {"qpn": 10, "psn": 500},                   # QP not in RTS
        {"qpn": 11, "psn": 0},                     # QP never configured
        {"qpn": 9, "psn": 1, "is_rd_rsp": 1},      # response inside a Write
        {"qpn": 9, "psn": 2},                      # rest of the Write
    ]
    bench.ack.queue.extend(records)
    bench.rd_err.queue.extend([{"qpn": 10, "wqe_idx": 0}, {"qpn": 11, "wqe_idx": 0}])
    await bench.drain(600)
    counters = bench.counters()
    dut._log.info("counters %s", counters)
    assert bench.got.get(9, 0) == 2
    assert counters == {"drop": 7, "nak": 0, "implied": 0, "rd_err": 2}
    assert bench.model.drops == 7 and bench.model.naks == 0
    assert bench.credits == 6

    # a later configuration of an idle QP starts a new PSN space
    await restart_with_send(bench, idle, 70000, 10)


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_ack_after_issue(dut):
    """ACKs sent one cycle after their issue records, behind a queue of issue records (R20)."""
    bench = Bench(dut, 24)
    await bench.start()
    requesters = [Requester(bench, qpn, 4, 1000 * qpn) for qpn in range(1, 9)]
    for requester in requesters:
        requester.configure()
    await bench.run(10)

    pending = deque()

    def answer(record):
        if record["kind"] == ISS_MESSAGE:
            pending.append({"qpn": record["qpn"], "psn": record["last_psn"]})

    bench.on_issue = answer

    def feed():
        while pending:
            bench.ack.queue.append(pending.popleft())

    bench.on_cycle = feed
    for round_index in range(40):
        for requester in requesters:
            requester.message(WQE_SEND, 1 + round_index % 3)
    await bench.drain(20000)
    assert bench.model.drops == 0
    check_all_completed(bench, requesters)


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_pool_fill(dut):
    """Fill the pool to 5,120 entries, with one open message per QP, and drain it (R12)."""
    bench = Bench(dut, 25)
    await bench.start()
    requesters = [Requester(bench, qpn, qpn % 32, qpn * 16) for qpn in range(1024)]
    for requester in requesters:
        requester.configure()
    await bench.drain(4000)

    # four single-packet messages per QP fill 4,096 entries, then one long Write each
    for round_index in range(4):
        for requester in requesters:
            requester.message(WQE_SEND if round_index % 2 else WQE_WRITE, 1)
    await bench.drain(12000)
    assert bench.model.in_use == 4096
    for requester in requesters:
        requester.message(WQE_WRITE, 8)
    await bench.drain(40000)
    assert bench.model.in_use == POOL
    dut._log.info("pool holds %d entries", bench.model.in_use)

    # acknowledge part of each long Write, then the rest, coalesced, with completions
    # taken slowly so that the walk waits for room
    bench.cmpl_ready_rate = 0.25
    for requester in requesters:
        bench.ack.queue.append({"qpn": requester.qpn, "psn": requester.psn - 5})
    await bench.drain(40000)
    assert bench.model.in_use == 1024
    assert bench.walk_waits > 100, "the walk never waited for completion room"
    bench.cmpl_ready_rate = 1.0
    for requester in requesters:
        requester.message(WQE_SEND, 1)
    for requester in requesters:
        bench.ack.queue.append({"qpn": requester.qpn, "psn": requester.psn - 1})
    await bench.drain(20000)
    assert bench.model.in_use == 0
    check_all_completed(bench, requesters)
    assert bench.credits == 1024 * 13


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_reset_mid_traffic(dut):
    """Reset with records in flight, then the first records in the first cycle after release."""
    bench = Bench(dut, 26)
    await bench.start()
    for round_index in range(2):
        requesters = [Requester(bench, qpn, 1, 77 * qpn + round_index) for qpn in (3, 4, 5)]
        for requester in requesters:
            requester.configure()
            random_messages(requester, 20, 4)
        peer = Peer(bench, requesters, ack_rate=0.5, swap_rate=0.0)
        await run_traffic(bench, peer, 150 + 50 * round_index)

        # everything in flight is lost with the reset
        for channel in bench.channels:
            channel.queue.clear()
        bench.model = TrackingModel()
        bench.got = {}
        bench.credits = 0
        requesters = [Requester(bench, qpn, 2, 1000 + qpn) for qpn in (3, 4, 5)]
        for requester in requesters:
            requester.configure()
        await bench.reset(3)
        for requester in requesters:
            random_messages(requester, 10, 4)
        peer = Peer(bench, requesters, ack_rate=0.5, swap_rate=0.0)
        await settle(bench, peer)
        check_all_completed(bench, requesters)


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_rates(dut):
    """Issue records at one per two cycles, and one retirement every two cycles in a walk."""
    bench = Bench(dut, 27)
    await bench.start()
    requesters = [Requester(bench, qpn, 0, 0) for qpn in range(16)]
    for requester in requesters:
        requester.configure()
    await bench.drain(200)

    issued = []
    bench.on_issue = lambda record: issued.append(bench.cycle)
    for _ in range(16):
        for requester in requesters:
            requester.message(WQE_SEND, 1)
    await bench.drain(2000)
    span = issued[-1] - issued[0]
    dut._log.info("%d issue records in %d cycles", len(issued), span)
    assert span <= 2 * len(issued) + 8, f"{len(issued)} issue records took {span} cycles"

    retired = []
    bench.on_cycle = lambda: retired.append(bench.cycle) if bench.pending and bench.pending[1] else None
    start = bench.cycle
    for requester in requesters:
        bench.ack.queue.append({"qpn": requester.qpn, "psn": 15})
    await bench.drain(2000)
    span = retired[-1] - start
    per_ack = (span - 16 * 16) / 16
    dut._log.info("256 retirements by 16 ACKs in %d cycles, %.1f cycles of overhead per ACK",
                  span, per_ack)
    assert span <= 16 * (2 * 16 + 8), f"retirement took {span} cycles"
    check_all_completed(bench, requesters)


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_completion_stall(dut):
    """A stalled completion port holds back acknowledgements, then issue records."""
    bench = Bench(dut, 28)
    await bench.start()
    qp = Requester(bench, 12, 6, 5000)
    qp.configure()
    await bench.run(5)
    for _ in range(8):
        qp.message(WQE_SEND, 1)
    await bench.drain(200)

    # one completion per ACK, with the completion port stopped
    bench.cmpl_ready_rate = 0.0
    for psn in range(5000, 5008):
        bench.ack.queue.append({"qpn": 12, "psn": psn})
    await bench.run(100)
    for _ in range(20):
        qp.message(WQE_WRITE, 2)
    await bench.run(100)
    assert bench.got.get(12, 0) == 0
    assert int(dut.cmpl_valid.value) == 1
    assert bench.iss.busy(), "issue records kept flowing behind a full completion queue"
    assert int(dut.iss_ready.value) == 0

    bench.cmpl_ready_rate = 1.0
    await bench.drain(2000)
    assert bench.got.get(12, 0) == 8
    assert bench.credits == 8
    bench.ack.queue.append({"qpn": 12, "psn": qp.psn - 1})
    await bench.drain(2000)
    assert bench.got.get(12, 0) == 28


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_cq_stall_holds_records(dut):
    """While the completion writer waits on a full CQ, no ACK or NAK record acts."""
    bench = Bench(dut, 29)
    await bench.start()
    qp = Requester(bench, 14, 6, 7000)
    qp.configure()
    await bench.run(5)
    for _ in range(6):
        qp.message(WQE_SEND, 1)
    await bench.drain(200)
    set_live_psn(bench, 14, qp.psn)

    # an ACK and a sequence error NAK behind it, both held by the stall
    stall = [1]

    def drive_stall():
        dut.cq_stall.value = stall[0]

    bench.on_cycle = drive_stall
    bench.ack.queue.append({"qpn": 14, "psn": 7001})
    bench.ack.queue.append({"qpn": 14, "psn": 7004, "syndrome": SYN_NAK_SEQ})
    await bench.run(300)
    assert bench.got.get(14, 0) == 0
    assert bench.credits == 0
    assert not bench.holds, f"hold asked for during the stall: {bench.holds}"
    assert not bench.rewinds

    stall[0] = 0
    done = await bench.run(600, stop=lambda: len(bench.rewinds) > 0)
    assert done, "NAK not applied after the stall"
    await bench.drain(2000)
    assert bench.got.get(14, 0) == 4
    assert bench.rewinds[-1][1][0] == 7004


# -----------------------------------------------------------------------------
# Sequence error NAK and go-back-N
# -----------------------------------------------------------------------------


def set_live_psn(bench, qpn, psn):
    """The QP context holds the live PSN, as the segmenter leaves it at check-in."""
    word = bench.contexts.get(qpn, 0x5A5A << 300 | 0x33 << 100 | qpn)
    bench.contexts[qpn] = field_set(word, SEND_PSN, psn)


async def nak_and_wait(bench, qpn, psn, limit=400, syndrome=SYN_NAK_SEQ):
    rewinds = len(bench.rewinds)
    bench.ack.queue.append({"qpn": qpn, "psn": psn, "syndrome": syndrome})
    done = await bench.run(limit, stop=lambda: len(bench.rewinds) > rewinds)
    dut = bench.dut
    assert done, (f"NAK of QP {qpn} at {psn} not applied: state {int(dut.state.value)}, "
                  f"hold {int(dut.u_pick.u_select.hold_state.value)}, holds {bench.holds}, "
                  f"expected {bench.expected}")
    return bench.rewinds[-1][1]


def replay(requester, wqes, rewind, horizon=None):
    """Issue records the segmenter sends again after a rewind to (psn, wqe_idx, msg_ofs).

    Every Send or Write packet after a message's first brings a live record. Below a replay
    horizon a further Read request is a replay record.
    """
    psn, wqe_idx, msg_ofs, _ = rewind
    requester.psn = psn
    requester.wqe_idx = wqe_idx
    queue = requester.bench.iss.queue

    def below(packet):
        return horizon is not None and 0 < psn_diff(horizon, packet) < (1 << 23)

    for op, first, last, slots in wqes:
        if psn_diff(last, psn) > psn_diff(last, first):
            continue
        record = {"qpn": requester.qpn, "wqe_idx": requester.wqe_idx, "slots": slots,
                  "wqe_op": op, "last_psn": last, "done": 1}
        if op == WQE_READ:
            kind = ISS_MESSAGE if first == psn else (ISS_REPLAY if below(psn) else ISS_READ)
            queue.append(dict(record, kind=kind, first_psn=first if first == psn else psn))
        else:
            if first == psn:
                queue.append(dict(record, kind=ISS_MESSAGE, first_psn=first))
            packet = psn_add(psn, 0 if first != psn else 1)
            while psn_diff(last, packet) < (1 << 23):
                queue.append(dict(record, kind=ISS_REPLAY, first_psn=packet, last_psn=packet,
                                  done=int(packet == last)))
                packet = psn_add(packet, 1)
        requester.psn = psn_add(last, 1)
        requester.wqe_idx = (requester.wqe_idx + 1) % (1 << 16)
        psn = requester.psn


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_nak_rewind(dut):
    """NAKs inside a Write, at a message start and inside a Read: truncation, credits, send state."""
    bench = Bench(dut, 41)
    await bench.start()
    qp = Requester(bench, 12, 3, PSN_MOD - 6)
    other = Requester(bench, 13, 4, 9000)
    qp.configure()
    other.configure()
    bench.pmtu[12] = 1
    await bench.run(5)

    # Send 3, Write 4, Send 1, Read 5 in one request, across the PSN wrap
    plan = [(WQE_SEND, 3), (WQE_WRITE, 4), (WQE_SEND, 1), (WQE_READ, 5)]
    wqes = qp.messages(plan)
    other.message(WQE_WRITE, 3)
    await bench.run(30)
    set_live_psn(bench, 12, qp.psn)
    in_use = bench.model.in_use

    # NAK inside the Write: the Send completes, the Write stays, the rest is discarded
    nak_psn = psn_add(wqes[1][1], 2)
    rewind = await nak_and_wait(bench, 12, nak_psn)
    assert rewind is not None
    assert rewind[0] == nak_psn and rewind[1] == 1 and rewind[2] == 2 * 256
    assert rewind[3] == psn_diff(qp.psn, nak_psn)
    assert bench.model.in_use == in_use - 3
    assert bench.got.get(12, 0) == 1

    # the segmenter sends the rest again, then a NAK at the start of the Read
    replay(qp, wqes, rewind)
    await bench.run(30)
    set_live_psn(bench, 12, qp.psn)
    rewind = await nak_and_wait(bench, 12, wqes[3][1])
    assert rewind is not None and rewind[0] == wqes[3][1] and rewind[2] == 0
    assert bench.got.get(12, 0) == 3

    # a NAK inside the Read reopens it for further requests
    replay(qp, wqes, rewind)
    await bench.run(30)
    set_live_psn(bench, 12, qp.psn)
    bench.ack.queue.append({"qpn": 12, "psn": wqes[3][1], "is_rd_rsp": 1})
    await bench.run(20)
    rewind = await nak_and_wait(bench, 12, psn_add(wqes[3][1], 2))
    assert rewind is not None and rewind[0] == psn_add(wqes[3][1], 1)
    assert rewind[2] == 256

    # a NAK outside the window and a NAK for a QP not in RTS are dropped
    drops = bench.model.drops
    assert await nak_and_wait(bench, 12, psn_add(qp.psn, 5)) is None
    assert await nak_and_wait(bench, 14, 0) is None
    assert bench.model.drops == drops + 2

    # the reissued Read and the other QP finish normally
    replay(qp, wqes, rewind)
    await bench.run(30)
    for response in range(psn_diff(wqes[3][2], wqes[3][1])):
        bench.ack.queue.append({"qpn": 12, "psn": psn_add(wqes[3][1], response + 1),
                                "is_rd_rsp": 1})
    bench.ack.queue.append({"qpn": 13, "psn": psn_add(other.psn, -1)})
    await bench.drain(2000)
    assert bench.got.get(12, 0) == 4 and bench.got.get(13, 0) == 1
    assert bench.model.in_use == 0
    assert int(probe(dut, "free_len").value) == int(probe(dut, "fresh").value), "entries lost by the truncation"
    assert bench.stats["nak_seq"] == 3 and bench.stats["drop_window"] + bench.stats["drop_state"] == 2
    assert [o.kind for o in bench.outcomes].count("rewind") == 3 and bench.outcomes[2].implied
    retx = sum(r[1][3] for r in bench.rewinds if r[1])
    assert bench.stats["retx"] == retx
    # three rewinds take a hold each, and the two dropped NAKs none
    assert not bench.held and len(bench.holds) == 6


# -----------------------------------------------------------------------------
# Error moves, reset, retry counts, RNR and the ACK timer
# -----------------------------------------------------------------------------


def flushed(requester, wqe_idx, status=CST_FLUSHED, syndrome=0):
    op, _ = requester.wqes[wqe_idx]
    return {"qpn": requester.qpn, "cqn": requester.cqn, "wqe_idx": wqe_idx, "opcode": op,
            "status": status, "syndrome": syndrome}


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_error_nak(dut):
    """A remote access NAK inside a Write: SUCCESS before it, the cause, then FLUSHED."""
    bench = Bench(dut, 51)
    await bench.start()
    qp = Requester(bench, 20, 5, 1000)
    other = Requester(bench, 21, 6, 50)
    qp.configure()
    other.configure()
    await bench.run(5)
    qp.message(WQE_SEND, 2)
    qp.message(WQE_WRITE, 4)
    qp.message(WQE_SEND, 1)
    other.message(WQE_SEND, 1)
    await bench.drain(400)
    assert bench.timers.get(20) == (TMR_ACK, 14)

    bench.ack.queue.append({"qpn": 20, "psn": 1003, "syndrome": SYN_NAK_ACCESS})
    await bench.drain(2000)
    completions = [c for c in bench.model.errors]
    assert completions == [(20, CST_REMOTE_ACCESS, 1003)]
    assert bench.err_events == bench.model.errors
    assert bench.got.get(20, 0) == 3
    assert bench.credits == 7
    assert bench.stats["nak_remote_access"] == 1
    assert 20 in bench.blocked and 20 not in bench.timers
    assert field_get(bench.contexts[20], STATE) == QPS_ERROR

    # records for the QP in error are dropped, and later WQEs are flushed
    drops = bench.stats["drop_state"]
    bench.ack.queue.append({"qpn": 20, "psn": 1006})
    bench.ack.queue.append({"qpn": 20, "psn": 1006, "syndrome": SYN_NAK_SEQ})
    await bench.drain(400)
    assert bench.stats["drop_state"] == drops + 2
    qp.wqes[3] = (WQE_WRITE, 2)
    qp.wqe_idx = 4
    bench.model.completions[20].append(flushed(qp, 3))
    bench.flush_recs.queue.append({"qpn": 20, "wqe_idx": 3, "slots": 2, "wqe_op": WQE_WRITE})
    # a flush record of a QP not in error completes nothing
    bench.flush_recs.queue.append({"qpn": 21, "wqe_idx": 0, "slots": 1, "wqe_op": WQE_SEND})
    await bench.drain(400)
    assert bench.got.get(20, 0) == 4 and bench.got.get(21, 0) == 0
    bench.ack.queue.append({"qpn": 21, "psn": 50})
    await bench.drain(400)
    check_all_completed(bench, [qp, other])


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_read_error(dut):
    """A payload read error on the second of three WQEs, and one for a QP already in error."""
    bench = Bench(dut, 52)
    await bench.start()
    qp = Requester(bench, 22, 7, PSN_MOD - 2)
    qp.configure()
    await bench.run(5)
    qp.message(WQE_SEND, 1)
    qp.message(WQE_WRITE, 3)
    qp.message(WQE_SEND, 2)
    await bench.run(30)
    bench.ack.queue.append({"qpn": 22, "psn": PSN_MOD - 2})
    await bench.drain(400)
    assert bench.got.get(22, 0) == 1

    bench.rd_err.queue.append({"qpn": 22, "wqe_idx": 1})
    await bench.drain(2000)
    assert bench.model.errors == [(22, CST_LOCAL_ACCESS, PSN_MOD - 1)]
    assert bench.err_events == bench.model.errors
    assert bench.flushes[-1] == (22, 1, FLUSH_ERROR)
    bench.rd_err.queue.append({"qpn": 22, "wqe_idx": 2})
    await bench.drain(400)
    assert len(bench.err_events) == 1
    check_all_completed(bench, [qp])
    assert bench.credits == 6


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_read_errors_back_to_back(dut):
    """Read errors of ten QPs in consecutive cycles, then a second one for the fourth QP.
    Every report is taken in its first cycle and each QP moves to error once."""
    bench = Bench(dut, 53)
    await bench.start()
    requesters = [Requester(bench, qpn, qpn % 8, (qpn * 0x1111) % PSN_MOD) for qpn in range(30, 40)]
    for requester in requesters:
        requester.configure()
    await bench.run(5)
    for requester in requesters:
        for _ in range(3):
            requester.message(WQE_SEND, 2)
    await bench.run(60)

    struck = requesters
    bench.iss.queue = deque()
    for requester in struck:
        bench.rd_err.queue.append({"qpn": requester.qpn, "wqe_idx": 1})
    bench.rd_err.queue.append({"qpn": struck[3].qpn, "wqe_idx": 2})
    refused = 0
    for _ in range(4000):
        await bench.run(1)
        if int(dut.rd_err_valid.value) and not int(dut.rd_err_ready.value):
            refused += 1
    assert refused == 0, f"read error refused in {refused} cycles"
    await bench.drain(2000)
    moved = sorted(qpn for qpn, cause, _ in bench.err_events if cause == CST_LOCAL_ACCESS)
    assert moved == [r.qpn for r in struck], f"error moves {moved}"
    assert bench.err_events == bench.model.errors


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_modify_error_during_nak(dut):
    """A MODIFY to ERROR waits for a sequence NAK's rewind, then flushes with no cause."""
    bench = Bench(dut, 53)
    await bench.start()
    qp = Requester(bench, 24, 8, 3000)
    qp.configure()
    await bench.run(5)
    qp.message(WQE_SEND, 2)
    qp.message(WQE_WRITE, 3)
    qp.message(WQE_SEND, 1)
    await bench.drain(400)

    bench.hold_delay = (40, 40)
    bench.ack.queue.append({"qpn": 24, "psn": 3003, "syndrome": SYN_NAK_SEQ})
    await bench.run(10)
    qp.modify(QPS_ERROR)
    await bench.drain(2000)
    assert [o.kind for o in bench.outcomes] == ["rewind", "error"]
    assert bench.model.errors == [] and bench.err_events == []
    assert bench.got.get(24, 0) == 3
    assert [c for c in bench.flushes] == [(24, 1, FLUSH_REWIND), (24, 1, FLUSH_ERROR)]
    assert bench.credits == 6

    # a second MODIFY to ERROR finds the QP in error and does nothing
    qp.modify(QPS_ERROR)
    await bench.drain(400)
    assert bench.outcomes[-1].kind == "drop" and len(bench.flushes) == 2


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_modify_reset(dut):
    """RESET with outstanding PSNs gives their credits back with no completions."""
    bench = Bench(dut, 54)
    await bench.start()
    qp = Requester(bench, 26, 9, 4000)
    qp.configure()
    await bench.run(5)
    qp.message(WQE_WRITE, 4)
    qp.message(WQE_READ, 3)
    await bench.run(30)
    bench.ack.queue.append({"qpn": 26, "psn": 4001})
    await bench.drain(400)
    assert bench.credits == 2

    qp.modify(QPS_RESET)
    await bench.drain(2000)
    assert bench.outcomes[-1].kind == "reset"
    assert bench.credits == 7 and bench.got.get(26, 0) == 0
    assert bench.model.in_use == 0
    assert int(probe(dut, "free_len").value) == int(probe(dut, "fresh").value), "entries lost by the reset"

    # written again, the QP starts a new PSN space
    await restart_with_send(bench, qp, 5000, 20)


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_cfg_applied(dut):
    """The applied pulse of a configuration record comes when the QP table takes it, or at
    the release of its move, and never when it is queued. A MODIFY to RESET queued while
    another QP's rewind holds the unit is applied only at its own release."""
    bench = Bench(dut, 56)
    await bench.start()
    log = {"queued": [], "taken": [], "moved": [], "applied": [], "released": []}

    async def watch():
        cycle = 0
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            cycle += 1
            if int(dut.rtx_cfg_valid.value) and int(dut.rtx_cfg_ready.value):
                log["queued"].append(cycle)
            if int(dut.u_pick.take_cfg.value):
                log["taken"].append(cycle)
            if int(dut.u_pick.u_select.release_hold.value):
                log["released"].append(cycle)
                if int(dut.u_pick.rec_cfg.value):
                    log["moved"].append(cycle)
            if int(dut.rtx_cfg_applied.value):
                log["applied"].append(cycle)

    def check(records):
        """Every record queued so far applied once, at its table write or its move's end."""
        assert len(log["queued"]) == records and len(log["applied"]) == records, log
        # the row is written in C, two cycles after the pick
        ends = sorted([taken + 2 for taken in log["taken"]] + log["moved"])
        assert log["applied"] == ends, log
        for queued, applied in zip(log["queued"], log["applied"]):
            assert applied >= queued + 2, f"record queued in cycle {queued} applied in {applied}"

    cocotb.start_soon(watch())
    moving = Requester(bench, 30, 3, 7000)
    resetting = Requester(bench, 31, 4, 8000)
    moving.configure()
    resetting.configure()
    await bench.run(5)
    moving.message(WQE_WRITE, 3)
    moving.message(WQE_SEND, 1)
    resetting.message(WQE_SEND, 2)
    await bench.drain(400)
    check(2)

    # a rewind of QP 30 holds the unit while the MODIFY to RESET of QP 31 waits
    bench.hold_delay = (150, 150)
    bench.ack.queue.append({"qpn": 30, "psn": 7002, "syndrome": SYN_NAK_SEQ})
    await bench.run(10)
    resetting.modify(QPS_RESET)
    await bench.drain(2000)
    assert [o.kind for o in bench.outcomes] == ["rewind", "reset"]
    assert bench.holds == [(30, 1), (30, 0), (31, 1), (31, 0)], bench.holds
    check(3)
    queued, applied = log["queued"][-1], log["applied"][-1]
    assert applied == log["moved"][-1] and applied > log["released"][0], log
    assert applied - queued > 300, f"MODIFY to RESET applied {applied - queued} cycles after it was queued"
    assert bench.got.get(31, 0) == 0

    # a WRITE and a MODIFY to RTS go through the table, a MODIFY to ERROR through its move,
    # and a second one through the move's drop
    bench.hold_delay = (0, 12)
    await restart_with_send(bench, resetting, 9000, 20)
    resetting.modify(QPS_RTS)
    await bench.drain(400)
    moving.modify(QPS_ERROR)
    await bench.drain(2000)
    moving.modify(QPS_ERROR)
    await bench.drain(400)
    assert [o.kind for o in bench.outcomes][2:] == ["error", "drop"]
    check(7)
    assert len(log["moved"]) == 3


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_ack_behind_queued_modify(dut):
    """An ACK record taken after a MODIFY to ERROR of its QP waits for the move, also while the
    move waits for another QP's rewind and for its own hold, so every WQE of the QP is FLUSHED."""
    bench = Bench(dut, 57)
    await bench.start()
    log = {"modify": [], "ack": [], "status": []}

    async def watch():
        cycle = 0
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            cycle += 1
            if int(dut.rtx_cfg_valid.value) and int(dut.rtx_cfg_ready.value):
                record = unpack(RTX_CFG, int(dut.rtx_cfg.value))
                if record["qpn"] == 33 and record["modify"]:
                    log["modify"].append(cycle)
            if int(dut.ack_valid.value) and int(dut.ack_ready.value):
                if unpack(ACK, int(dut.ack.value))["qpn"] == 33:
                    log["ack"].append(cycle)
            if int(dut.cmpl_valid.value) and int(dut.cmpl_ready.value):
                cmpl = unpack(CMPL, int(dut.cmpl.value))
                if cmpl["qpn"] == 33:
                    log["status"].append(cmpl["status"])

    cocotb.start_soon(watch())
    rewinding = Requester(bench, 32, 3, 7000)
    moving = Requester(bench, 33, 4, 8000)
    rewinding.configure()
    moving.configure()
    await bench.run(5)
    rewinding.message(WQE_WRITE, 3)
    for _ in range(3):
        moving.message(WQE_SEND, 1)
    await bench.drain(400)

    # the move waits for QP 32's rewind, then for its own hold, with the ACK queued behind it
    bench.hold_delay = (150, 150)
    bench.ack.queue.append({"qpn": 32, "psn": 7002, "syndrome": SYN_NAK_SEQ})
    await bench.run(10)
    moving.modify(QPS_ERROR)
    await bench.run(4)
    bench.ack.queue.append({"qpn": 33, "psn": 8002})
    await bench.drain(3000)

    assert log["modify"] and log["ack"] and log["ack"][0] > log["modify"][0], log
    assert [o.kind for o in bench.outcomes] == ["rewind", "error"]
    assert log["status"] == [CST_FLUSHED] * 3, log


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_retry_exhaustion(dut):
    """Sequence NAKs use up the retry count, an ACK of new PSNs reloads it, copies are dropped."""
    bench = Bench(dut, 55)
    await bench.start()
    qp = Requester(bench, 28, 10, 6000)
    qp.retry_cnt = 2
    qp.configure()
    reload = Requester(bench, 29, 11, 100)
    reload.retry_cnt = 1
    reload.configure()
    await bench.run(5)
    qp.message(WQE_WRITE, 8)
    reload.message(WQE_WRITE, 8)
    write = [(WQE_WRITE, 6000, 6007, qp.wqes[0][1])]
    reload_write = [(WQE_WRITE, 100, 107, reload.wqes[0][1])]
    await bench.drain(400)

    async def send_again(requester, wqes, rewind):
        replay(requester, wqes, rewind)
        await bench.drain(400)
        set_live_psn(bench, requester.qpn, requester.psn)

    # two rewinds inside the Write, a copy of the second, then no retry left
    rewind = await nak_and_wait(bench, 28, 6001)
    assert rewind[0] == 6001
    await send_again(qp, write, rewind)
    rewind = await nak_and_wait(bench, 28, 6003)
    assert rewind[0] == 6003
    await send_again(qp, write, rewind)
    assert await nak_and_wait(bench, 28, 6003) is None
    await nak_and_wait(bench, 28, 6005)
    await bench.drain(2000)
    assert bench.model.errors == [(28, CST_RETRY_EXCEEDED, 6005)]
    assert bench.err_events == bench.model.errors
    assert bench.stats["nak_seq"] == 3 and bench.stats["drop_window"] == 1
    check_all_completed(bench, [qp])

    # one retry: NAK, ACK of new PSNs, NAK again, and the QP stays up
    rewind = await nak_and_wait(bench, 29, 102)
    assert rewind[0] == 102
    await send_again(reload, reload_write, rewind)
    bench.ack.queue.append({"qpn": 29, "psn": 103})
    await bench.drain(400)
    rewind = await nak_and_wait(bench, 29, 105)
    assert rewind[0] == 105
    await send_again(reload, reload_write, rewind)
    bench.ack.queue.append({"qpn": 29, "psn": 107})
    await bench.drain(400)
    assert len(bench.model.errors) == 1
    check_all_completed(bench, [qp, reload])


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_rnr(dut):
    """RNR NAK: rewind, block and RNR timer, unblock on the fire, then RNR retries run out."""
    bench = Bench(dut, 56)
    await bench.start()
    qp = Requester(bench, 32, 12, 8000)
    qp.rnr_retry = 1
    qp.configure()
    await bench.run(5)
    qp.message(WQE_SEND, 1)
    qp.message(WQE_WRITE, 3)
    await bench.drain(400)

    rewind = await nak_and_wait(bench, 32, 8002, syndrome=SYN_RNR | 5)
    assert rewind[0] == 8002 and rewind[3] == 2
    await bench.drain(400)
    assert bench.got.get(32, 0) == 1
    assert bench.stats["nak_rnr"] == 1 and bench.stats["rnr_wait"] == 1
    assert bench.timers.get(32) == (TMR_RNR, 5) and 32 in bench.blocked

    # a stale ACK fire during the wait changes nothing, the RNR fire unblocks
    bench.fire(32, TMR_ACK)
    await bench.drain(400)
    assert bench.outcomes[-1].kind == "drop" and 32 in bench.blocked
    bench.fire(32, TMR_RNR)
    await bench.drain(400)
    assert 32 not in bench.blocked and bench.timers.get(32) == (TMR_ACK, 14)

    # the RNR retry count is spent
    replay(qp, [(WQE_SEND, 8000, 8000, qp.wqes[0][1]), (WQE_WRITE, 8001, 8003, qp.wqes[1][1])],
           rewind)
    await bench.drain(400)
    set_live_psn(bench, 32, 8004)
    await nak_and_wait(bench, 32, 8002, syndrome=SYN_RNR | 9)
    await bench.drain(2000)
    assert bench.model.errors == [(32, CST_RNR_EXCEEDED, 8002)]
    assert bench.err_events == bench.model.errors
    check_all_completed(bench, [qp])
    bench.fire(32, TMR_RNR)
    await bench.drain(400)
    assert 32 in bench.blocked


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_ack_timer(dut):
    """ACK timer arm, re-arm and disarm, a timeout rewind, stale fires and timeouts running out."""
    bench = Bench(dut, 57)
    await bench.start()
    qp = Requester(bench, 34, 13, 9000)
    qp.timeout = 10
    qp.configure()
    short = Requester(bench, 35, 14, 300)
    short.retry_cnt = 1
    short.configure()
    await bench.run(5)

    qp.message(WQE_SEND, 1)
    await bench.drain(400)
    assert bench.timer_cmds == [(34, TMR_ACK, 10)]
    qp.message(WQE_SEND, 2)
    await bench.drain(400)
    assert len(bench.timer_cmds) == 1
    bench.ack.queue.append({"qpn": 34, "psn": 9000})
    await bench.drain(400)
    assert bench.timer_cmds[-1] == (34, TMR_ACK, 10) and len(bench.timer_cmds) == 2
    bench.ack.queue.append({"qpn": 34, "psn": 9002})
    await bench.drain(400)
    assert bench.timer_cmds[-1] == (34, TMR_DISARM, 0)

    # a stale fire with nothing outstanding is dropped
    bench.fire(34, TMR_ACK)
    await bench.drain(400)
    assert bench.outcomes[-1].kind == "drop" and bench.stats["timeout"] == 0

    # a timeout goes back to the oldest unacknowledged PSN
    first = qp.psn
    plan = [(WQE_SEND, 3), (WQE_WRITE, 2)]
    wqes = qp.messages(plan)
    await bench.drain(400)
    bench.ack.queue.append({"qpn": 34, "psn": first})
    await bench.drain(400)
    bench.fire(34, TMR_ACK)
    await bench.drain(2000)
    outcome = bench.outcomes[-1]
    assert outcome.kind == "rewind" and outcome.psn == first + 1 and outcome.timeout
    assert bench.stats["timeout"] == 1 and bench.stats["retx"] == 4
    replay(qp, wqes, bench.rewinds[-1][1], horizon=outcome.horizon)
    await bench.drain(400)
    bench.ack.queue.append({"qpn": 34, "psn": psn_add(qp.psn, -1)})
    await bench.drain(400)
    check_all_completed(bench, [qp])

    # timeouts with one retry: a rewind, then the error
    short.message(WQE_SEND, 2)
    await bench.drain(400)
    bench.fire(35, TMR_ACK)
    await bench.drain(2000)
    replay(short, [(WQE_SEND, 300, 301, 1)], bench.rewinds[-1][1],
           horizon=bench.outcomes[-1].horizon)
    await bench.drain(400)
    bench.fire(35, TMR_ACK)
    await bench.drain(2000)
    assert bench.model.errors == [(35, CST_RETRY_EXCEEDED, 300)]
    assert bench.err_events == bench.model.errors
    assert bench.stats["timeout"] == 3
    check_all_completed(bench, [short])


# -----------------------------------------------------------------------------
# Read limit
# -----------------------------------------------------------------------------


def gate_clears(bench, qpn):
    return sum(1 for b in bench.blocks if b == (qpn, 0, 1))


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_read_limit(dut):
    """Read requests counted per QP: the gate opens below max_rd on issue, and on the last response
    only for a QP held at its limit, since the gate is open otherwise."""
    bench = Bench(dut, 61)
    await bench.start()
    # Three requests go out against a limit of two, past the gate the scheduler keeps, so
    # that the clears at the limit can be counted.
    bench.iss.read_gate = False
    qp = Requester(bench, 40, 15, 100)
    qp.max_rd = 2
    qp.configure()
    await bench.run(5)

    qp.message(WQE_READ, 2)
    await bench.drain(400)
    assert gate_clears(bench, 40) == 1
    qp.message(WQE_READ, 3, requests=2)
    qp.message(WQE_SEND, 1)
    await bench.drain(400)
    assert gate_clears(bench, 40) == 1, "gate opened at the limit"

    responses = [(100, 1), (101, 1), (102, 1), (103, 2), (104, 2)]
    for psn, clears in responses:
        bench.ack.queue.append({"qpn": 40, "psn": psn, "is_rd_rsp": 1})
        await bench.drain(400)
        assert gate_clears(bench, 40) == clears, f"after the response at {psn}"
    assert bench.got.get(40, 0) == 2
    bench.ack.queue.append({"qpn": 40, "psn": 105})
    await bench.drain(400)
    check_all_completed(bench, [qp])
    assert int(probe(dut, "free_len").value) == int(probe(dut, "fresh").value)


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_split_read_rewind(dut):
    """A sequence NAK inside the second request of a split Read, then the Read completes once."""
    bench = Bench(dut, 62)
    await bench.start()
    qp = Requester(bench, 42, 16, PSN_MOD - 3)
    qp.configure()
    await bench.run(5)
    first = qp.psn
    qp.message(WQE_READ, 6, requests=3)
    records = [r for r in bench.iss.queue if r["qpn"] == 42]
    qp.message(WQE_SEND, 1)
    await bench.drain(400)
    assert bench.model.in_use == 4

    # responses up to the middle of the second request, then a NAK two further on
    second = records[1]["first_psn"]
    psn = first
    while psn != psn_add(second, 1):
        bench.ack.queue.append({"qpn": 42, "psn": psn, "is_rd_rsp": 1})
        psn = psn_add(psn, 1)
    await bench.drain(400)
    rewind = await nak_and_wait(bench, 42, psn_add(second, 1))
    assert rewind[0] == psn_add(second, 1) and rewind[1] == 0
    assert rewind[2] == psn_diff(rewind[0], first) * 256
    await bench.drain(400)

    # the segmenter asks for the rest in one request, and the Send follows
    qp.psn = rewind[0]
    last = psn_add(first, 5)
    bench.iss.queue.append({"kind": ISS_READ, "qpn": 42, "wqe_idx": 0, "slots": records[0]["slots"],
                            "wqe_op": WQE_READ, "first_psn": qp.psn, "last_psn": last, "done": 1})
    bench.iss.queue.append({"kind": ISS_MESSAGE, "qpn": 42, "wqe_idx": 1,
                            "slots": qp.wqes[1][1], "wqe_op": WQE_SEND,
                            "first_psn": psn_add(last, 1), "last_psn": psn_add(last, 1),
                            "done": 1})
    await bench.drain(400)
    psn = rewind[0]
    while psn != psn_add(last, 1):
        bench.ack.queue.append({"qpn": 42, "psn": psn, "is_rd_rsp": 1})
        psn = psn_add(psn, 1)
    bench.ack.queue.append({"qpn": 42, "psn": psn})
    await bench.drain(400)
    check_all_completed(bench, [qp])
    assert bench.model.in_use == 0
    assert int(probe(dut, "free_len").value) == int(probe(dut, "fresh").value)


# -----------------------------------------------------------------------------
# Errors and resets under traffic
# -----------------------------------------------------------------------------


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_random_errors(dut):
    """Read errors, MODIFY to ERROR and to RESET on random QPs while the others run."""
    bench = Bench(dut, 71)
    await bench.start()
    requesters = [Requester(bench, qpn, qpn % 8, (qpn * 0x3001 + 0xFFFF80) % PSN_MOD)
                  for qpn in (2, 3, 5, 8, 13, 21, 34, 55)]
    for requester in requesters:
        requester.configure()
    await bench.run(20)
    for requester in requesters:
        random_messages(requester, 25, 6)
    peer = Peer(bench, requesters, swap_rate=0.0)
    bench.cmpl_ready_rate = 0.8
    rng = bench.rng
    reset = set()
    struck = set()
    for cycle in range(6000):
        if cycle % 400 == 200 and len(struck) < 6:
            victim = rng.choice([r for r in requesters if r.qpn not in struck])
            struck.add(victim.qpn)
            peer.requesters.pop(victim.qpn)
            # the QP stops issuing: records not yet presented are never sent
            bench.iss.queue = deque(r for r in bench.iss.queue if r["qpn"] != victim.qpn)
            kind = rng.choice(("rd_err", "error", "reset"))
            if kind == "rd_err":
                bench.rd_err.queue.append(
                    {"qpn": victim.qpn, "wqe_idx": rng.choice(list(victim.wqes))})
            elif kind == "error":
                victim.modify(QPS_ERROR)
            else:
                victim.modify(QPS_RESET)
                reset.add(victim.qpn)
            dut._log.info("cycle %d: %s on QP %d", cycle, kind, victim.qpn)
        if cycle % 97 == 50:
            bench.fire(rng.choice(requesters).qpn, TMR_RNR)
        peer.tick()
        await bench.run(1)
    await settle(bench, peer)
    live = [r for r in requesters if r.qpn not in reset]
    check_all_completed(bench, live)
    errors = [e for e in bench.model.errors]
    assert bench.err_events == errors
    dut._log.info("outcomes %s, errors %s", [o.kind for o in bench.outcomes], errors)
    assert int(probe(dut, "free_len").value) == int(probe(dut, "fresh").value), "tracking entries lost"


# -----------------------------------------------------------------------------
# Go-back-N under traffic
# -----------------------------------------------------------------------------


class RewindPeer:
    """In-order responder for Sends and Writes that loses packets, answers RNR and times out.

    After each rewind the segmenter model sends the issue records again from the rewind PSN,
    with a live record for every packet after a message's first.
    """

    def __init__(self, bench, requesters, faults=6, lose_rate=0.0):
        self.bench = bench
        self.rng = bench.rng
        self.requesters = {r.qpn: r for r in requesters}
        self.sent = {r.qpn: r.psn for r in requesters}
        self.acked = {r.qpn: r.psn for r in requesters}
        self.faults = {r.qpn: faults for r in requesters}
        self.waiting = set()
        self.lose_rate = lose_rate
        self.plans = {r.qpn: [] for r in requesters}
        bench.on_issue = self.issued
        bench.on_outcome = self.rewound

    def message(self, requester, op, packets):
        first = requester.psn
        requester.message(op, packets)
        self.plans[requester.qpn].append(
            (op, first, psn_add(first, packets - 1), self.bench.iss.queue[-1]["slots"]))

    def issued(self, record):
        qpn = record["qpn"]
        if qpn in self.sent and record["kind"] != ISS_HOLD_ACK:
            last = record["last_psn"]
            if record["kind"] == ISS_MESSAGE and record["wqe_op"] != WQE_READ:
                last = record["first_psn"]
            self.sent[qpn] = psn_add(last, 1)

    def rewound(self, outcome):
        qpn = outcome.qpn
        if outcome.kind != "rewind" or qpn not in self.sent:
            return
        requester = self.requesters[qpn]
        self.sent[qpn] = outcome.psn
        end = requester.psn
        replay(requester, self.plans[qpn], (outcome.psn, outcome.wqe_idx, outcome.msg_ofs, 0),
               horizon=outcome.horizon if outcome.replay else None)
        assert requester.psn == end
        if outcome.rnr_code is not None:
            self.waiting.add(qpn)
        # a Read repeated from the rewind PSN is answered again from there
        if self.read_at(qpn, outcome.psn) and psn_diff(self.acked[qpn], outcome.psn) < (1 << 23):
            self.acked[qpn] = outcome.psn

    def read_at(self, qpn, psn):
        for op, first, last, _ in self.plans[qpn]:
            if psn_diff(psn, first) <= psn_diff(last, first):
                return op == WQE_READ
        return False

    def tick(self):
        bench = self.bench
        rng = self.rng
        if len(bench.ack.queue) > 2 or bench.expected or rng.random() >= 0.3:
            return
        qpn = rng.choice(list(self.sent))
        if qpn in self.waiting:
            if rng.random() < 0.1:
                self.waiting.discard(qpn)
                bench.fire(qpn, TMR_RNR)
            return
        sent, acked = self.sent[qpn], self.acked[qpn]
        ahead = psn_diff(sent, acked)
        if ahead == 0 or ahead >= (1 << 23):
            # packets sent again below the responder's PSN bring its newest ACK once more
            if bench.model.qps[qpn].una != acked and rng.random() < 0.2:
                bench.ack.queue.append({"qpn": qpn, "psn": psn_add(acked, -1)})
            return
        if self.faults[qpn] and rng.random() < 0.25:
            self.faults[qpn] -= 1
            kind = rng.choice(("seq", "rnr", "timeout"))
            if kind == "seq":
                bench.ack.queue.append({"qpn": qpn, "psn": acked, "syndrome": SYN_NAK_SEQ})
            elif kind == "rnr":
                bench.ack.queue.append({"qpn": qpn, "psn": acked, "syndrome": SYN_RNR | 3})
            else:
                bench.fire(qpn, TMR_ACK)
            return
        if self.read_at(qpn, acked):
            # one response per PSN, now and then lost on the way
            if rng.random() >= self.lose_rate:
                bench.ack.queue.append({"qpn": qpn, "psn": acked, "is_rd_rsp": 1,
                                        "bth_opcode": 0x0D})
            self.acked[qpn] = psn_add(acked, 1)
            return
        psn = acked
        while psn_diff(sent, psn) > 1 and not self.read_at(qpn, psn_add(psn, 1)) \
                and rng.random() < 0.7:
            psn = psn_add(psn, 1)
        bench.ack.queue.append({"qpn": qpn, "psn": psn})
        self.acked[qpn] = psn_add(psn, 1)

    def settled(self):
        return all(self.acked[q] == r.psn == self.bench.model.qps[q].una
                   for q, r in self.requesters.items())


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_random_go_back_n(dut):
    """Sequence NAKs, RNR NAKs and timeouts with replays on six QPs under coalesced ACKs."""
    bench = Bench(dut, 72)
    await bench.start()
    requesters = [Requester(bench, qpn, qpn % 16, (qpn * 0x1F00F + 0xFFFFF0) % PSN_MOD)
                  for qpn in (1, 4, 9, 16, 25, 36)]
    for requester in requesters:
        requester.configure()
    await bench.run(20)
    peer = RewindPeer(bench, requesters)
    for _ in range(30):
        for requester in requesters:
            peer.message(requester, bench.rng.choice((WQE_SEND, WQE_WRITE)), bench.rng.randint(1, 5))
    bench.cmpl_ready_rate = 0.8
    for cycle in range(30000):
        if peer.settled() and bench.quiet():
            break
        peer.tick()
        # a QP left with nothing to answer times out
        if cycle % 500 == 499:
            for qpn in peer.requesters:
                qp = bench.model.qps[qpn]
                if qp.messages and not qp.rnr_wait and peer.sent[qpn] == peer.acked[qpn]:
                    bench.fire(qpn, TMR_ACK)
        await bench.run(1)
    assert peer.settled(), "the peer did not see every PSN"
    await bench.drain()
    check_all_completed(bench, requesters)
    kinds = [o.kind for o in bench.outcomes]
    dut._log.info("%d rewinds, %d drops, stats %s", kinds.count("rewind"), kinds.count("drop"),
                  {k: v for k, v in bench.stats.items() if v and k != "retx"})
    assert kinds.count("rewind") > 2 and "error" not in kinds
    assert bench.stats["nak_seq"] and bench.stats["nak_rnr"] and bench.stats["timeout"]


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_random_lost_responses(dut):
    """Reads among Sends and Writes with lost responses: implied sequence errors and replays."""
    bench = Bench(dut, 73)
    await bench.start()
    requesters = [Requester(bench, qpn, qpn % 16, (qpn * 0x2F00F + 0xFFFFE0) % PSN_MOD)
                  for qpn in (6, 7, 11, 19)]
    for requester in requesters:
        requester.configure()
    await bench.run(20)
    peer = RewindPeer(bench, requesters, faults=2, lose_rate=0.1)
    for _ in range(25):
        for requester in requesters:
            op = bench.rng.choice((WQE_SEND, WQE_WRITE, WQE_READ))
            peer.message(requester, op, bench.rng.randint(1, 4))
    for cycle in range(40000):
        if peer.settled() and bench.quiet():
            break
        peer.tick()
        if cycle % 500 == 499:
            for qpn in peer.requesters:
                qp = bench.model.qps[qpn]
                if qp.messages and not qp.rnr_wait and peer.sent[qpn] == peer.acked[qpn]:
                    bench.fire(qpn, TMR_ACK)
        await bench.run(1)
    assert peer.settled(), "the peer did not see every PSN"
    await bench.drain()
    check_all_completed(bench, requesters)
    implied = [o for o in bench.outcomes if o.kind == "rewind" and o.implied]
    dut._log.info("%d rewinds, %d implied, stats %s", len(bench.outcomes), len(implied),
                  {k: v for k, v in bench.stats.items() if v and k != "retx"})
    assert implied, "no lost response raised an implied sequence error"


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_replay_rules(dut):
    """Window to the horizon, acknowledgements cut at the live PSN and a rewind during a replay."""
    bench = Bench(dut, 63)
    await bench.start()
    qp = Requester(bench, 44, 17, 200)
    qp.configure()
    await bench.run(5)
    wqes = qp.messages(((WQE_SEND, 2), (WQE_WRITE, 3), (WQE_SEND, 1)))
    await bench.drain(400)

    # a timeout goes back to 200 and replays up to the live PSN 206
    bench.fire(44, TMR_ACK)
    await bench.drain(400)
    outcome = bench.outcomes[-1]
    assert outcome.kind == "rewind" and outcome.psn == 200 and outcome.horizon == 206
    assert bench.timers.get(44) is None

    # nothing is sent again yet: an ACK inside the old range acknowledges nothing
    drops = bench.stats["drop_window"]
    bench.ack.queue.append({"qpn": 44, "psn": 203})
    await bench.drain(400)
    assert bench.got.get(44, 0) == 0 and bench.stats["drop_window"] == drops

    # the first Send again, then an old coalesced ACK that is cut back to it
    bench.iss.queue.extend([
        {"kind": ISS_MESSAGE, "qpn": 44, "wqe_idx": 0, "slots": wqes[0][3], "wqe_op": WQE_SEND,
         "first_psn": 200, "last_psn": 201, "done": 1},
        {"kind": ISS_REPLAY, "qpn": 44, "wqe_idx": 0, "slots": wqes[0][3], "wqe_op": WQE_SEND,
         "first_psn": 201, "last_psn": 201, "done": 1}])
    await bench.drain(400)
    bench.ack.queue.append({"qpn": 44, "psn": 204})
    await bench.drain(400)
    assert bench.got.get(44, 0) == 1 and bench.model.qps[44].una == 202

    # the Write again up to 203, and a sequence NAK at 203 keeps the replay and its horizon
    bench.iss.queue.extend([
        {"kind": ISS_MESSAGE, "qpn": 44, "wqe_idx": 1, "slots": wqes[1][3], "wqe_op": WQE_WRITE,
         "first_psn": 202, "last_psn": 204, "done": 1},
        {"kind": ISS_REPLAY, "qpn": 44, "wqe_idx": 1, "slots": wqes[1][3], "wqe_op": WQE_WRITE,
         "first_psn": 203, "last_psn": 203, "done": 1}])
    await bench.drain(400)
    rewind = await nak_and_wait(bench, 44, 203)
    assert rewind[0] == 203
    outcome = bench.outcomes[-1]
    assert outcome.replay and outcome.horizon == 206

    # the rest again, and the last ACK ends the replay at the horizon
    replay(qp, wqes, rewind, horizon=206)
    await bench.drain(400)
    bench.ack.queue.append({"qpn": 44, "psn": 205})
    await bench.drain(400)
    check_all_completed(bench, [qp])
    assert not bench.model.qps[44].replay


# -----------------------------------------------------------------------------
# Back-to-back records
# -----------------------------------------------------------------------------

# A record that retires one message takes three cycles in the walk stage, and the
# next record of the same QP enters five cycles after it, with the row forwarded.
WALK_CYCLES = 3
SAME_QP_CYCLES = 5


def check_entry_rate(bench, start):
    """Every ACK record enters the walk stage as soon as the pipeline rules allow."""
    entries = bench.ack_entries[start:]
    last = {}
    for index, (cycle, qpn) in enumerate(entries):
        if index:
            bound = entries[index - 1][0] + WALK_CYCLES
            if qpn in last:
                bound = max(bound, last[qpn] + SAME_QP_CYCLES)
            assert cycle <= bound, (
                f"ACK record {index} of QP {qpn} entered at cycle {cycle}, by {bound} expected "
                f"({entries[max(0, index - 3):index + 1]})")
        last[qpn] = cycle
    return [b[0] - a[0] for a, b in zip(entries, entries[1:])]


async def post_sends(bench, requesters, count):
    firsts = {}
    for requester in requesters:
        firsts[requester.qpn] = requester.psn
        for _ in range(count):
            requester.message(WQE_SEND, 1)
    await bench.drain(2000)
    return firsts


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_back_to_back_same_qp(dut):
    """ACK records of one QP back to back, each retiring one message, across the PSN wrap."""
    bench = Bench(dut, 51)
    await bench.start()
    requester = Requester(bench, 5, 2, PSN_MOD - 4)
    requester.configure()
    await bench.run(5)
    firsts = await post_sends(bench, [requester], 10)

    start = len(bench.ack_entries)
    forwards = []
    bench.on_cycle = lambda: forwards.append(bench.cycle) if int(probe(dut, "b_forward").value) else None
    for index in range(10):
        bench.ack.queue.append({"qpn": 5, "psn": psn_add(firsts[5], index)})
    await bench.drain(2000)
    check_all_completed(bench, [requester])
    gaps = check_entry_rate(bench, start)
    assert forwards, "no row forwarded into the bound stage"
    dut._log.info("same-QP ACK records entered the walk stage %s cycles apart", gaps)
    assert bench.model.drops == 0 and bench.model.in_use == 0


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_back_to_back_alternating(dut):
    """ACK records alternating between two QPs, then among three, one message each."""
    bench = Bench(dut, 52)
    await bench.start()
    requesters = [Requester(bench, qpn, qpn % 4, 1000 * qpn) for qpn in (7, 8, 9)]
    for requester in requesters:
        requester.configure()
    await bench.run(5)
    firsts = await post_sends(bench, requesters[:2], 8)

    start = len(bench.ack_entries)
    forwards = []
    bench.on_cycle = lambda: forwards.append(bench.cycle) if (
        int(probe(dut, "c_forward").value) and int(dut.c_bound.value)
        or int(probe(dut, "b_forward").value)) else None
    for index in range(8):
        for qpn in (7, 8):
            bench.ack.queue.append({"qpn": qpn, "psn": psn_add(firsts[qpn], index)})
    await bench.drain(2000)
    bench.on_cycle = None
    gaps = check_entry_rate(bench, start)
    dut._log.info("two QPs: ACK records entered the walk stage %s cycles apart", gaps)
    assert max(gaps) <= WALK_CYCLES, f"two QPs in turn took {gaps}"
    assert forwards, "no row forwarded to a younger record"

    start = len(bench.ack_entries)
    for requester in requesters:
        requester.message(WQE_SEND, 1)
    firsts = await post_sends(bench, requesters, 8)
    for index in range(9):
        for qpn in (7, 8, 9):
            psn = psn_add(firsts[qpn], index - 1)
            bench.ack.queue.append({"qpn": qpn, "psn": psn})
    await bench.drain(2000)
    gaps = check_entry_rate(bench, start)
    dut._log.info("three QPs: ACK records entered the walk stage %s cycles apart", gaps)
    assert max(gaps[1:]) <= WALK_CYCLES, f"three QPs in turn took {gaps}"
    check_all_completed(bench, requesters)
    assert bench.model.drops == 0


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_ack_with_append(dut):
    """An issue record and the ACK record that covers it offered in the same cycle, per QP."""
    bench = Bench(dut, 53)
    await bench.start()
    requesters = [Requester(bench, qpn, 1, 77 * qpn) for qpn in (2, 3, 4, 5)]
    for requester in requesters:
        requester.configure()
    await bench.run(5)
    for _ in range(6):
        for requester in requesters:
            psn = requester.psn
            requester.message(WQE_SEND, 1)
            bench.ack.queue.append({"qpn": requester.qpn, "psn": psn})
        await bench.run(3)
    await bench.drain(4000)
    check_all_completed(bench, requesters)
    assert bench.model.drops == 0, "an ACK record was applied before the issue record it covers"


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_nak_after_ack(dut):
    """A sequence error NAK right behind an ACK record of the same QP, with more ACK records behind it."""
    bench = Bench(dut, 54)
    await bench.start()
    qp = Requester(bench, 6, 1, 500)
    other = Requester(bench, 10, 2, 900)
    qp.configure()
    other.configure()
    bench.pmtu[6] = 1
    await bench.run(5)
    wqes = []
    for _ in range(6):
        first = qp.psn
        qp.message(WQE_SEND, 1)
        wqes.append((WQE_SEND, first, first, bench.iss.queue[-1]["slots"]))
    await post_sends(bench, [other], 4)
    set_live_psn(bench, 6, qp.psn)

    # ACK of the first two, NAK at the fourth, then ACK records of the other QP, which are
    # picked behind the NAK and picked again after its recovery
    cancels = []
    bench.on_cycle = lambda: cancels.append(bench.cycle) if (
        int(dut.ack_cancel.value) and (int(dut.b_valid.value) or int(dut.c_valid.value)
                                       or int(dut.take_ack.value))) else None
    bench.ack.queue.append({"qpn": 6, "psn": 501})
    bench.ack.queue.append({"qpn": 6, "psn": 503, "syndrome": SYN_NAK_SEQ})
    for index in range(4):
        bench.ack.queue.append({"qpn": 10, "psn": 900 + index})
    done = await bench.run(400, stop=lambda: bench.rewinds)
    assert done, "NAK not applied"
    rewind = bench.rewinds[-1][1]
    assert rewind is not None and rewind[0] == 503 and rewind[1] == 3 and rewind[2] == 0
    assert rewind[3] == 3
    assert bench.got.get(6, 0) == 3
    assert cancels, "no record was picked behind the NAK"
    bench.on_cycle = None

    replay(qp, wqes, rewind)
    await bench.run(30)
    bench.ack.queue.append({"qpn": 6, "psn": 505})
    await bench.drain(2000)
    check_all_completed(bench, [qp, other])
    assert bench.stats["nak_seq"] == 1 and len(bench.holds) == 2


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_issue_during_walk(dut):
    """Issue records of other QPs arrive while one ACK record walks 24 messages."""
    bench = Bench(dut, 55)
    await bench.start()
    long_qp = Requester(bench, 20, 0, 3000)
    others = [Requester(bench, qpn, qpn % 4, 40 * qpn) for qpn in (21, 22, 23)]
    for requester in [long_qp] + others:
        requester.configure()
    await bench.run(5)
    firsts = await post_sends(bench, [long_qp], 24)

    issue_cycles = []
    bench.on_issue = lambda record: issue_cycles.append(bench.cycle)
    bench.ack.queue.append({"qpn": 20, "psn": psn_add(firsts[20], 23)})
    starts = {}
    for requester in others:
        starts[requester.qpn] = requester.psn
        for _ in range(3):
            requester.message(WQE_WRITE, 2)
    await bench.drain(4000)
    assert bench.got.get(20, 0) == 24
    # a message record and a live record for each two-packet Write
    assert len(issue_cycles) == 18

    for requester in others:
        bench.ack.queue.append({"qpn": requester.qpn, "psn": psn_add(requester.psn, -1)})
    await bench.drain(2000)
    check_all_completed(bench, [long_qp] + others)
    assert bench.model.drops == 0 and bench.model.in_use == 0



@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_nak_behind_finish_wait(dut):
    """A sequence error NAK behind an ACK record of another QP that waits in the finish stage."""
    bench = Bench(dut, 56)
    await bench.start()
    acked = Requester(bench, 6, 1, 500)
    naked = Requester(bench, 10, 2, 900)
    reader = Requester(bench, 14, 3, 1300)
    for requester in (acked, naked, reader):
        requester.configure()
    await bench.run(5)
    acked.message(WQE_SEND, 1)
    wqes = []
    for _ in range(4):
        first = naked.psn
        naked.message(WQE_SEND, 1)
        wqes.append((WQE_SEND, first, first, bench.iss.queue[-1]["slots"]))
    await bench.drain(2000)
    set_live_psn(bench, 10, naked.psn)

    # The Read request arrives as the ACK record reaches the row stage, so its gate
    # message keeps the ACK record in the finish stage in the cycle after the walk stops.
    bench.ack.queue.append({"qpn": 6, "psn": 500})
    bench.ack.queue.append({"qpn": 10, "psn": 902, "syndrome": SYN_NAK_SEQ})
    finish_waits = 0
    for _ in range(400):
        await bench.run(1)
        if int(dut.c_bound.value) and not reader.wqes:
            reader.message(WQE_READ, 1)
        if int(dut.fin_valid.value) and not int(dut.finish_go.value) and int(dut.b_valid.value):
            finish_waits += 1
        if bench.rewinds:
            break
    assert reader.wqes and finish_waits, "the NAK never met an ACK record held in the finish stage"
    assert bench.rewinds, "NAK not applied"
    assert bench.rewinds[-1] == (10, (902, 2, 0, 2)), f"rewind {bench.rewinds[-1]}"
    assert bench.got.get(6, 0) == 1 and bench.got.get(10, 0) == 2

    replay(naked, wqes, bench.rewinds[-1][1])
    await bench.run(30)
    bench.ack.queue.append({"qpn": 10, "psn": 903})
    bench.ack.queue.append({"qpn": 14, "psn": 1300, "is_rd_rsp": 1, "bth_opcode": 0x10})
    await bench.drain(2000)
    check_all_completed(bench, [acked, naked, reader])
    assert bench.stats["nak_seq"] == 1 and len(bench.holds) == 2
