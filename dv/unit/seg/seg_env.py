# =============================================================================
# seg_env.py : models of the units around the segmenter
# =============================================================================

from collections import deque

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from seg_model import (
    BUILD_CMD,
    CRED_REQ,
    CRED_RSP,
    DMA_CMD,
    GNT_HOLD_ACK,
    GNT_PACKET,
    GRANT,
    HDR_DESC,
    HEAD_REQ,
    INLINE_BEAT,
    ISSUE_REC,
    QPC,
    QPC_CHECKIN,
    QPC_CHECKOUT,
    QPC_READ,
    QPC_REQ,
    QPC_RSP,
    RELEASE,
    SEND_STATE,
    WQE_BEAT,
)


def start_clock(dut):
    Clock(dut.clk, 2, unit="ns").start()


def get(handle):
    value = handle.value
    try:
        return value.to_unsigned()
    except AttributeError:
        return int(value)


class Knobs:
    """Backpressure and latency settings, one probability or range each."""

    def __init__(self, **values):
        self.grant_gap = 0.0
        self.hold_rate = 0.0
        self.qpc_ready = 1.0
        self.qpc_latency = (3, 3)
        self.ci_ready = 1.0
        self.head_ready = 1.0
        self.beat_gap = 0.0
        self.release_ready = 1.0
        self.release_delay = (2, 2)
        self.credit_delay = (2, 2)
        self.credit_policy = "all"
        self.ackreq_bits = 2
        self.build_gap = 0.0
        self.dma_ready = 1.0
        self.inl_ready = 1.0
        self.hdr_ready = 1.0
        self.iss_ready = 1.0
        for name, value in values.items():
            if not hasattr(self, name):
                raise AttributeError(name)
            setattr(self, name, value)


class Bench:
    """One cycle loop: drive at the falling edge, sample the settled values, apply them next cycle."""

    def __init__(self, dut, rng, knobs, contexts, wqes, builds=(), holds=()):
        self.dut = dut
        self.rng = rng
        self.k = knobs
        self.cycle = 0
        self.errors = []

        self.ctx_words = {qpn: ctx.word() for qpn, ctx in contexts.items()}
        self.heads = {qpn: deque(items) for qpn, items in wqes.items()}
        self.busy = set()
        self.holds = deque(holds)
        self.builds = deque(builds)
        self.checked_out = set()

        self.grant_log = []
        self.credit_log = []
        self.checkin_log = []
        self.note_log = []
        self.hdr_log = []
        self.dma_log = []
        self.inline_log = []
        self.issue_log = []
        self.grant_cycles = []
        self.note_cycles = []
        self.gate_log = []
        self.gate_cycles = []
        self.iss_offer_cycles = []
        self.iss_waiting = False

        self.offer = None
        self.rr = 0
        self.qpc_queue = deque()
        self.streams = deque()
        self.beat_no = 0
        self.clear_at = []
        self.credit_queue = deque()
        self.build_offer = None

        self.fired = {}

    # -------------------------------------------------------------------------
    # Setup
    # -------------------------------------------------------------------------

    def idle_inputs(self):
        dut = self.dut
        for name in (
            "grant_valid",
            "qpc_co_ready",
            "qpc_co_rsp_valid",
            "qpc_ci_ready",
            "head_req_ready",
            "wqe_valid",
            "release_ready",
            "cred_rsp_valid",
            "build_valid",
            "dma_cmd_ready",
            "inl_ready",
            "hdr_ready",
            "iss_ready",
        ):
            getattr(dut, name).value = 0
        for name in ("grant", "qpc_co_rsp", "wqe", "cred_rsp", "build"):
            getattr(dut, name).value = 0
        # the AckReq interval as the registers unit presents it, a mask of low PSN bits
        dut.ackreq_mask.value = (1 << self.k.ackreq_bits) - 1

    def chance(self, probability):
        return probability >= 1.0 or self.rng.random() < probability

    def span(self, bounds):
        return self.rng.randint(bounds[0], bounds[1])

    # -------------------------------------------------------------------------
    # Drive
    # -------------------------------------------------------------------------

    def has_work(self, qpn):
        return bool(self.heads.get(qpn))

    def pick_grant(self):
        if self.holds and self.chance(self.k.hold_rate):
            qpn = self.holds[0]
            if qpn not in self.busy:
                self.holds.popleft()
                return (GNT_HOLD_ACK, qpn)
        if not self.chance(1.0 - self.k.grant_gap):
            return None
        order = sorted(self.heads)
        for step in range(len(order)):
            qpn = order[(self.rr + step) % len(order)]
            if qpn not in self.busy and self.has_work(qpn):
                self.rr = (self.rr + step + 1) % len(order)
                return (GNT_PACKET, qpn)
        if self.holds and self.holds[0] not in self.busy:
            return (GNT_HOLD_ACK, self.holds.popleft())
        return None

    def drive(self):
        dut = self.dut

        if self.offer is None:
            self.offer = self.pick_grant()
        dut.grant_valid.value = int(self.offer is not None)
        if self.offer is not None:
            dut.grant.value = GRANT.pack(kind=self.offer[0], qpn=self.offer[1])

        dut.qpc_co_ready.value = int(self.chance(self.k.qpc_ready))
        if self.qpc_queue and self.qpc_queue[0][0] <= self.cycle:
            _, qpn, word = self.qpc_queue.popleft()
            dut.qpc_co_rsp_valid.value = 1
            dut.qpc_co_rsp.value = QPC_RSP.pack(qpn=qpn, rdata=word)
        else:
            dut.qpc_co_rsp_valid.value = 0
        dut.qpc_ci_ready.value = int(self.chance(self.k.ci_ready))

        dut.head_req_ready.value = int(self.chance(self.k.head_ready))
        if self.streams and self.chance(1.0 - self.k.beat_gap):
            wqe, beats = self.streams[0]
            dut.wqe_valid.value = 1
            dut.wqe.value = WQE_BEAT.pack(
                data=beats[self.beat_no], beat=self.beat_no, last=int(self.beat_no == len(beats) - 1),
                wqe_idx=wqe.wqe_idx,
            )
        else:
            dut.wqe_valid.value = 0
        dut.release_ready.value = int(self.chance(self.k.release_ready))

        if self.credit_queue and self.credit_queue[0][0] <= self.cycle:
            _, got = self.credit_queue.popleft()
            dut.cred_rsp_valid.value = 1
            dut.cred_rsp.value = CRED_RSP.pack(got=got)
        else:
            dut.cred_rsp_valid.value = 0

        if self.build_offer is None and self.builds and self.chance(1.0 - self.k.build_gap):
            self.build_offer = self.builds.popleft()
        dut.build_valid.value = int(self.build_offer is not None)
        if self.build_offer is not None:
            dut.build.value = BUILD_CMD.pack(**self.build_offer)

        dut.dma_cmd_ready.value = int(self.chance(self.k.dma_ready))
        dut.inl_ready.value = int(self.chance(self.k.inl_ready))
        dut.hdr_ready.value = int(self.chance(self.k.hdr_ready))
        dut.iss_ready.value = int(self.chance(self.k.iss_ready))

    # -------------------------------------------------------------------------
    # Sample, in the read-only phase before the rising edge
    # -------------------------------------------------------------------------

    def sample(self):
        dut = self.dut
        f = {}

        def both(valid, ready):
            return get(getattr(dut, valid)) and get(getattr(dut, ready))

        f["grant"] = both("grant_valid", "grant_ready")
        f["qpc_co"] = get(dut.qpc_co) if both("qpc_co_valid", "qpc_co_ready") else None
        f["qpc_ci"] = get(dut.qpc_ci) if both("qpc_ci_valid", "qpc_ci_ready") else None
        f["head_req"] = get(dut.head_req) if both("head_req_valid", "head_req_ready") else None
        f["wqe"] = both("wqe_valid", "wqe_ready")
        f["release"] = get(dut.rel) if both("release_valid", "release_ready") else None
        f["checkin"] = get(dut.checkin_qpn) if get(dut.checkin_valid) else None
        f["cred_req"] = get(dut.cred_req) if get(dut.cred_req_valid) else None
        f["build"] = both("build_valid", "build_ready")
        f["dma"] = get(dut.dma_cmd) if both("dma_cmd_valid", "dma_cmd_ready") else None
        f["inl"] = get(dut.inl) if both("inl_valid", "inl_ready") else None
        f["hdr"] = get(dut.hdr) if both("hdr_valid", "hdr_ready") else None
        f["iss"] = get(dut.iss) if both("iss_valid", "iss_ready") else None
        f["iss_offer"] = get(dut.iss_valid)
        f["gate"] = get(dut.read_gate_qpn) if get(dut.read_gate_valid) else None
        f["rsp_free"] = get(dut.rsp_free)
        f["active"] = get(dut.active)
        self.fired = f

    # -------------------------------------------------------------------------
    # Apply what happened at the rising edge
    # -------------------------------------------------------------------------

    def error(self, text):
        if len(self.errors) < 20:
            self.errors.append(f"cycle {self.cycle}: {text}")

    def commit(self):
        f = self.fired
        if not f:
            return

        if f["grant"]:
            kind, qpn = self.offer
            self.grant_log.append((kind, qpn))
            self.grant_cycles.append(self.cycle)
            if kind == GNT_PACKET:
                self.busy.add(qpn)
            self.offer = None

        if f["qpc_co"] is not None:
            req = QPC_REQ.unpack(f["qpc_co"])
            qpn = req["qpn"]
            if req["op"] == QPC_CHECKOUT:
                if qpn in self.checked_out:
                    self.error(f"QP {qpn} checked out twice")
                self.checked_out.add(qpn)
            elif req["op"] != QPC_READ:
                self.error(f"client 0 sent op {req['op']}")
            latency = self.span(self.k.qpc_latency)
            due = max(self.cycle + latency, self.qpc_queue[-1][0] + 1 if self.qpc_queue else 0)
            self.qpc_queue.append((due, qpn, self.ctx_words[qpn]))

        if f["qpc_ci"] is not None:
            req = QPC_REQ.unpack(f["qpc_ci"])
            qpn = req["qpn"]
            if req["op"] != QPC_CHECKIN:
                self.error(f"client 1 sent op {req['op']}")
            if qpn not in self.checked_out:
                self.error(f"QP {qpn} checked in without a checkout")
            self.checked_out.discard(qpn)
            send = req["wdata"] >> (512 - SEND_STATE.width)
            word = QPC.unpack(self.ctx_words[qpn])
            word["send"] = send
            self.ctx_words[qpn] = QPC.pack(**word)
            self.checkin_log.append({"qpn": qpn, **SEND_STATE.unpack(send)})

        if f["head_req"] is not None:
            qpn = HEAD_REQ.unpack(f["head_req"])["qpn"]
            if not self.heads.get(qpn):
                self.error(f"head request for QP {qpn} with no WQE")
            else:
                wqe = self.heads[qpn][0]
                self.streams.append((wqe, wqe.beats()))

        if f["wqe"]:
            self.beat_no += 1
            if self.beat_no == len(self.streams[0][1]):
                self.streams.popleft()
                self.beat_no = 0

        if f["release"] is not None:
            qpn = RELEASE.unpack(f["release"])["qpn"]
            self.note_log.append(("release", qpn))
            self.note_cycles.append(self.cycle)
            if self.heads.get(qpn):
                self.heads[qpn].popleft()
            else:
                self.error(f"release of QP {qpn} with no WQE")
            self.clear_at.append((self.cycle + self.span(self.k.release_delay), qpn))

        if f["checkin"] is not None:
            self.note_log.append(("checkin", f["checkin"]))
            self.note_cycles.append(self.cycle)
            self.busy.discard(f["checkin"])

        if f["cred_req"] is not None:
            want = CRED_REQ.unpack(f["cred_req"])["want"]
            got = self.credit_grant(want)
            self.credit_log.append((want, got))
            self.credit_queue.append((self.cycle + self.span(self.k.credit_delay), got))

        if f["build"]:
            self.build_offer = None

        if f["dma"] is not None:
            self.dma_log.append(DMA_CMD.unpack(f["dma"]))
        if f["inl"] is not None:
            self.inline_log.append(INLINE_BEAT.unpack(f["inl"]))
        if f["hdr"] is not None:
            self.hdr_log.append(HDR_DESC.unpack(f["hdr"]))
        # an issue record counts as offered from the first cycle it is valid
        if f["iss_offer"] and not self.iss_waiting:
            self.iss_offer_cycles.append(self.cycle)
            self.iss_waiting = True
        if f["iss"] is not None:
            self.issue_log.append(ISSUE_REC.unpack(f["iss"]))
            self.iss_waiting = False
        if f["gate"] is not None:
            self.gate_log.append(f["gate"])
            self.gate_cycles.append(self.cycle)

        for entry in [item for item in self.clear_at if item[0] <= self.cycle]:
            self.clear_at.remove(entry)
            self.busy.discard(entry[1])

    def credit_grant(self, want):
        policy = self.k.credit_policy
        if policy == "all":
            return want
        if policy == "none":
            return 0
        return self.rng.randint(0, want)

    # -------------------------------------------------------------------------
    # Run
    # -------------------------------------------------------------------------

    def quiet(self):
        return (
            not any(self.heads.values())
            and not self.builds
            and self.build_offer is None
            and self.offer is None
            and not self.holds
            and not self.qpc_queue
            and not self.streams
            and not self.credit_queue
        )

    async def step(self):
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        self.commit()
        self.drive()
        await ReadOnly()
        self.sample()

    async def run(self, limit, settle=20):
        idle = 0
        finished = False
        while self.cycle < limit and not finished:
            await self.step()
            if self.quiet() and not self.fired["active"]:
                idle += 1
                finished = idle >= settle
            else:
                idle = 0
        await FallingEdge(self.dut.clk)
        return finished
