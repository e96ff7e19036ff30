# =============================================================================
# test_sched.py : QP scheduler, holds, credits and fetch picker
# =============================================================================

import heapq
import itertools
import math
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

TOPLEVEL = "lyr_sched_tb"
SOURCES = [
    "rtl/lyr_pkg.sv",
    "rtl/lyr_fifo.sv",
    "rtl/lyr_ram_1r1w.sv",
    "rtl/lyr_sched_pick.sv",
    "rtl/lyr_sched.sv",
    "dv/unit/sched/lyr_sched_tb.sv",
]

# -----------------------------------------------------------------------------
# Constants
# -----------------------------------------------------------------------------

NUM_QP = 1024
CREDITS = 4096
RTX = 0
REGS = 1
OWNER_NAMES = {RTX: "RTX", REGS: "REGS"}
GNT_PACKET = 0
GNT_HOLD_ACK = 1
PERIOD_PS = 1740
SHARE_TOLERANCE = 0.02


# -----------------------------------------------------------------------------
# Reference model of the weighted round robin
# -----------------------------------------------------------------------------


class WrrModel:
    """Rounds over a fixed set of always-backlogged QPs: each gets exactly its weight."""

    def __init__(self, weights):
        self.weights = dict(weights)
        self.left = dict(weights)
        self.rounds = 0
        self.counts = {qpn: 0 for qpn in weights}

    def grant(self, qpn):
        assert qpn in self.left, f"grant of QP {qpn}, which has no work"
        assert self.left[qpn] > 0, (
            f"QP {qpn} granted beyond its weight {self.weights[qpn]} in round {self.rounds}"
        )
        self.left[qpn] -= 1
        self.counts[qpn] += 1
        if not any(self.left.values()):
            self.rounds += 1
            self.left = dict(self.weights)

    def check_shares(self, log):
        total_weight = sum(self.weights.values())
        total = sum(self.counts.values())
        for qpn, weight in sorted(self.weights.items()):
            ideal = weight / total_weight
            share = self.counts[qpn] / total
            log.info(
                "QP %4d weight %2d: %5d grants, share %.4f, ideal %.4f", qpn, weight, self.counts[qpn], share, ideal
            )
            assert abs(share - ideal) <= SHARE_TOLERANCE * ideal + weight / total, (
                f"QP {qpn} share {share:.4f} against {ideal:.4f}"
            )
            assert self.rounds * weight <= self.counts[qpn] <= (self.rounds + 1) * weight


# -----------------------------------------------------------------------------
# Input channels
# -----------------------------------------------------------------------------


class Channel:
    """An always-accepted input: at most one transfer per cycle, in due-cycle order."""

    order = itertools.count()

    def __init__(self, dut, valid, fields):
        """Values pushed as callables are evaluated in the cycle they are driven."""
        self.valid = getattr(dut, valid)
        self.fields = {name: getattr(dut, signal) for name, signal in fields.items()}
        self.heap = []

    def push(self, cycle, **values):
        heapq.heappush(self.heap, (cycle, next(self.order), values))

    def clear(self):
        self.heap = []

    def idle(self):
        return not self.heap

    def drive(self, cycle):
        if self.heap and self.heap[0][0] <= cycle:
            _, _, values = heapq.heappop(self.heap)
            values = {name: value() if callable(value) else value for name, value in values.items()}
            self.valid.value = 1
            for name, value in values.items():
                self.fields[name].value = value
            return values
        self.valid.value = 0
        return None


# -----------------------------------------------------------------------------
# Environment: segmenter, prefetch and owner models with checks
# -----------------------------------------------------------------------------


class QpState:
    def __init__(self):
        self.wqes = 0  # complete WQEs still to send, math.inf for a backlog
        self.packets_per_wqe = 1
        self.packet_in_wqe = 0
        self.has_work = False
        self.outstanding = False
        self.blocked_regs = False
        self.blocked_rtx = False
        self.gated = False
        self.block_slip = 0
        self.hold = {RTX: None, REGS: None}  # None, "waiting" or "acked"
        self.hold_slip = {RTX: 0, REGS: 0}
        self.fetches_wanted = 0
        self.refetch_cycle = None  # cycle of a retransmit block clear, which asks for a fetch


class SchedEnv:
    def __init__(self, dut, seed):
        self.dut = dut
        self.log = dut._log
        self.rng = random.Random(seed)
        self.cycle = 0
        self.cfg = Channel(
            dut,
            "sched_cfg_valid",
            {"qpn": "cfg_qpn", "weight": "cfg_weight", "weight_wr": "cfg_weight_wr", "blocked": "cfg_blocked"},
        )
        self.fetch_need = Channel(dut, "fetch_need_valid", {"qpn": "fetch_need_qpn"})
        self.work = Channel(
            dut,
            "work_upd_valid",
            {"qpn": "work_qpn", "has_work": "work_has_work", "clear_busy": "work_clear_busy"},
        )
        self.checkin = Channel(dut, "checkin_valid", {"qpn": "checkin_qpn"})
        self.holds = {
            RTX: Channel(dut, "hold_rtx_valid", {"qpn": "hold_rtx_qpn", "set": "hold_rtx_set"}),
            REGS: Channel(dut, "hold_regs_valid", {"qpn": "hold_regs_qpn", "set": "hold_regs_set"}),
        }
        self.block = Channel(dut, "block_valid", {"qpn": "block_qpn", "set": "block_set", "read": "block_read"})
        self.read_gate = Channel(dut, "read_gate_valid", {"qpn": "read_gate_qpn"})
        self.credit_ret = Channel(dut, "credit_ret_valid", {"value": "credit_ret"})
        self.cred_req = Channel(dut, "cred_req_valid", {"want": "cred_want"})
        self.channels = [self.cfg, self.fetch_need, self.work, self.checkin, self.block, self.read_gate,
                         self.credit_ret, self.cred_req]
        self.channels += list(self.holds.values())

        self.grant_ready = lambda cycle: True
        self.fetch_ready = lambda cycle: True
        self.busy_delay = lambda qpn: 4
        self.fetch_delay = lambda qpn: 3
        self.on_grant = None
        self.wrr = None
        self.credit_delay = None  # cycles until a taken credit comes back, None to keep it
        self.reset_cycles = 0
        self.release_next = False
        self.released = False
        self.first_inputs = None
        self.reset_model()

    def reset_model(self):
        self.qps = [QpState() for _ in range(NUM_QP)]
        for channel in self.channels:
            channel.clear()
        self.grants = []
        self.hold_acks = []
        self.fetches = []
        self.packet_grants = 0
        self.credits_got = 0
        self.credits_returned = 0
        self.cred_requests = []
        self.free_history = {}
        self.ret_history = {}
        self.active_history = {}
        self.ram_history = {}

    # -- running ---------------------------------------------------------------

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, PERIOD_PS, unit="ps").start())
        dut.rst_n.value = 0
        dut.enable.value = 0
        dut.grant_ready.value = 0
        dut.fetch_req_ready.value = 0
        for channel in self.channels:
            channel.valid.value = 0
            for field in channel.fields.values():
                field.value = 0
        cocotb.start_soon(self.run())
        await self.reset()

    async def reset(self, cycles=4, first_inputs=None):
        """Reset for some cycles. first_inputs() queues inputs for the first cycle after release."""
        self.reset_cycles = cycles
        self.first_inputs = first_inputs
        self.released = False
        await self.until(lambda: self.released, cycles + 4, "reset release")

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            cycle = self.cycle
            if self.reset_cycles:
                dut.rst_n.value = 0
                for channel in self.channels:
                    channel.valid.value = 0
                self.reset_cycles -= 1
                self.release_next = self.reset_cycles == 0
                continue
            if self.release_next:
                self.reset_model()
                if self.first_inputs is not None:
                    self.first_inputs()
                dut.rst_n.value = 1
                self.release_next = False
                self.released = True
            ready = self.grant_ready(cycle)
            fetch_ready = self.fetch_ready(cycle)
            dut.grant_ready.value = int(ready)
            dut.fetch_req_ready.value = int(fetch_ready)
            driven = {}
            for channel in self.channels:
                driven[id(channel)] = channel.drive(cycle)
            await ReadOnly()
            self.apply_driven(cycle, driven)
            self.sample(cycle, ready, fetch_ready)

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def until(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await RisingEdge(self.dut.clk)
        assert condition(), f"timed out waiting for {what}"

    def inputs_idle(self):
        return all(channel.idle() for channel in self.channels)

    def quiet(self):
        return self.inputs_idle() and not any(qp.outstanding for qp in self.qps) and not int(self.dut.grant_valid.value)

    # -- stimulus --------------------------------------------------------------

    def configure(self, qpn, weight, blocked=False, at=None):
        self.cfg.push(self.cycle if at is None else at, qpn=qpn, weight=weight - 1, weight_wr=1, blocked=int(blocked))

    def post(self, qpn, wqes, packets_per_wqe=1, at=None):
        qp = self.qps[qpn]
        qp.packets_per_wqe = packets_per_wqe
        had_work = qp.wqes > 0
        qp.wqes += wqes
        if not had_work and not qp.outstanding:
            self.work.push(self.cycle if at is None else at, qpn=qpn, has_work=1, clear_busy=0)

    def hold(self, owner, qpn, set_hold, at=None):
        self.holds[owner].push(self.cycle if at is None else at, qpn=qpn, set=int(set_hold))

    def set_block(self, qpn, blocked, at=None):
        self.block.push(self.cycle if at is None else at, qpn=qpn, set=int(blocked), read=0)

    def gate(self, qpn, at=None):
        self.read_gate.push(self.cycle if at is None else at, qpn=qpn)

    def clear_gate(self, qpn, at=None):
        self.block.push(self.cycle if at is None else at, qpn=qpn, set=0, read=1)

    def return_credits(self, count, at=None):
        self.credit_ret.push(self.cycle if at is None else at, value=count)

    def request_credits(self, want, at=None):
        self.cred_req.push(self.cycle if at is None else at, want=want)

    def want_fetches(self, qpn, count, at=None):
        qp = self.qps[qpn]
        qp.fetches_wanted += count
        self.fetch_need.push(self.cycle if at is None else at, qpn=qpn)

    # -- model updates for inputs taken this cycle -----------------------------

    def apply_driven(self, cycle, driven):
        for owner, channel in self.holds.items():
            values = driven[id(channel)]
            if values is None:
                continue
            qp = self.qps[values["qpn"]]
            if values["set"]:
                qp.hold[owner] = "waiting"
                qp.hold_slip[owner] = 0
            else:
                qp.hold[owner] = None

        # work first: a weight write in the same cycle wins, as in the design
        values = driven[id(self.work)]
        if values is not None:
            qp = self.qps[values["qpn"]]
            qp.has_work = bool(values["has_work"])
            if values["clear_busy"]:
                qp.outstanding = False
        values = driven[id(self.checkin)]
        if values is not None:
            self.qps[values["qpn"]].outstanding = False

        # a gate clear goes first: a gate set in the same cycle wins, as in the design
        for channel in (self.cfg, self.block, self.read_gate):
            values = driven[id(channel)]
            if values is None:
                continue
            qp = self.qps[values["qpn"]]
            was_blocked = qp.blocked_regs or qp.blocked_rtx or qp.gated
            if channel is self.cfg:
                qp.blocked_regs = bool(values["blocked"])
                if values["weight_wr"]:
                    qp.has_work = False
            elif channel is self.read_gate:
                qp.gated = True
            elif values["read"]:
                assert qp.gated, f"cycle {cycle} QP {values['qpn']}: test clears a gate that is not set"
                qp.gated = False
            else:
                qp.blocked_rtx = bool(values["set"])
                if not values["set"]:
                    qp.refetch_cycle = cycle
            if not was_blocked:
                qp.block_slip = 0

        values = driven[id(self.credit_ret)]
        self.ret_history[cycle] = 0 if values is None else values["value"]
        self.credits_returned += self.ret_history[cycle]
        values = driven[id(self.cred_req)]
        if values is not None:
            self.cred_requests.append((cycle, values["want"]))

    # -- outputs ---------------------------------------------------------------

    def sample(self, cycle, ready, fetch_ready):
        dut = self.dut
        free = int(dut.credit_free.value)
        self.free_history[cycle] = free
        self.active_history[cycle] = int(dut.active.value)
        self.ram_history[cycle] = int(dut.wrr_ram_enable.value)
        assert free <= CREDITS, f"credit_free {free} above {CREDITS}"

        if ready and int(dut.grant_valid.value):
            qpn = int(dut.grant_qpn.value)
            kind = int(dut.grant_kind.value)
            if kind == GNT_PACKET:
                self.packet_granted(cycle, qpn)
            else:
                assert kind == GNT_HOLD_ACK, f"grant kind {kind}"
                self.hold_acked(cycle, RTX, qpn)

        if int(dut.regs_hold_ack_valid.value):
            self.hold_acked(cycle, REGS, int(dut.regs_hold_ack_qpn.value))

        if fetch_ready and int(dut.fetch_req_valid.value):
            qpn = int(dut.fetch_req_qpn.value)
            self.fetches.append((cycle, qpn))
            qp = self.qps[qpn]

            # a block clear in this very cycle sets the need again, so it asks for one more request
            refetch = qp.refetch_cycle is not None and qp.refetch_cycle < cycle
            if refetch:
                qp.refetch_cycle = None
            assert qp.fetches_wanted > 0 or refetch, f"fetch request for QP {qpn}, which needs none"
            if qp.fetches_wanted:
                qp.fetches_wanted -= 1
                if qp.fetches_wanted:
                    self.fetch_need.push(cycle + self.fetch_delay(qpn), qpn=qpn)

        if int(dut.cred_rsp_valid.value):
            self.credit_answered(cycle, int(dut.cred_got.value))

    def packet_granted(self, cycle, qpn):
        qp = self.qps[qpn]
        where = f"cycle {cycle} QP {qpn}"
        assert not qp.outstanding, f"{where}: granted again before check-in"
        assert qp.has_work and qp.wqes > 0, f"{where}: granted without work"
        for owner in (RTX, REGS):
            state = qp.hold[owner]
            assert state != "acked", f"{where}: granted after the {OWNER_NAMES[owner]} hold was acknowledged"
            if state == "waiting":
                qp.hold_slip[owner] += 1
                assert qp.hold_slip[owner] <= 1, f"{where}: second grant after the {OWNER_NAMES[owner]} hold"
        if qp.blocked_regs or qp.blocked_rtx or qp.gated:
            qp.block_slip += 1
            assert qp.block_slip <= 1, f"{where}: granted while blocked"
        self.grants.append((cycle, qpn))
        self.packet_grants += 1
        if self.credit_delay is not None:
            self.credit_ret.push(cycle + self.credit_delay, value=1)
        if self.wrr is not None:
            self.wrr.grant(qpn)

        # segmenter: check in, or release at the end of the WQE
        qp.outstanding = True
        qp.packet_in_wqe += 1
        due = cycle + self.busy_delay(qpn)
        if qp.packet_in_wqe < qp.packets_per_wqe:
            self.checkin.push(due, qpn=qpn)
        else:
            qp.packet_in_wqe = 0
            qp.wqes -= 1
            self.work.push(due, qpn=qpn, has_work=lambda qp=qp: int(qp.wqes > 0), clear_busy=1)
        if self.on_grant is not None:
            self.on_grant(cycle, qpn)

    def hold_acked(self, cycle, owner, qpn):
        qp = self.qps[qpn]
        where = f"cycle {cycle} QP {qpn} {OWNER_NAMES[owner]}"
        assert qp.hold[owner] == "waiting", f"{where}: acknowledgement of a hold in state {qp.hold[owner]}"
        assert not qp.outstanding, f"{where}: acknowledged before the last grant checked in"
        qp.hold[owner] = "acked"
        self.hold_acks.append((cycle, owner, qpn))

    def credit_answered(self, cycle, got):
        assert self.cred_requests, f"cycle {cycle}: credit answer without a request"
        asked, want = self.cred_requests.pop(0)
        assert cycle == asked + 2, f"credit answer at cycle {cycle} for a request at {asked}"
        free = self.free_history[asked + 1]
        assert got == min(want, free), f"cycle {cycle}: got {got} for want {want} with {free} free"
        self.credits_got += got
        if self.credit_delay is not None and got:
            self.credit_ret.push(cycle + self.credit_delay, value=got)

    def expected_free(self):
        return CREDITS - self.packet_grants - self.credits_got + self.credits_returned

    async def settle(self, limit=2000):
        await self.until(self.quiet, limit, "the scheduler to settle")
        await self.cycles(8)
        await ReadOnly()
        assert self.quiet(), "traffic resumed while settling"
        await RisingEdge(self.dut.clk)

    async def drain(self, qpns, limit=2000):
        """Stop granting, let every grant check in, then withdraw the QPs' work."""
        self.dut.enable.value = 0
        await self.settle(limit)
        for qpn in qpns:
            qp = self.qps[qpn]
            qp.wqes = 0
            if qp.has_work:
                self.work.push(self.cycle, qpn=qpn, has_work=0, clear_busy=0)
        await self.settle(limit)

    def check_credits(self):
        free = int(self.dut.credit_free.value)
        assert free == self.expected_free(), (
            f"credit_free {free}, model {self.expected_free()} "
            f"({self.packet_grants} grants, {self.credits_got} got, {self.credits_returned} returned)"
        )


async def make_env(dut, seed):
    env = SchedEnv(dut, seed)
    await env.start()
    return env


def spread_qpns(rng, count):
    """QPs drawn across every group, with some sharing a group."""
    picked = set()
    while len(picked) < count:
        picked.add(rng.randrange(NUM_QP))
    return sorted(picked)


async def bring_up(env, weights, wqes=math.inf, packets_per_wqe=1):
    for qpn, weight in weights.items():
        env.configure(qpn, weight)
    await env.until(env.cfg.idle, len(weights) + 4, "weight writes")
    await env.cycles(1)
    for qpn in weights:
        if wqes:
            env.post(qpn, wqes, packets_per_wqe)
    await env.until(lambda: env.work.idle() and env.cfg.idle(), 4 * len(weights) + 20, "bring-up")
    await env.cycles(4)


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_wrr_shares(dut):
    """Weights 1, 4 and 16 keep their shares with grants busy for many cycles (R18, case 6)."""
    env = await make_env(dut, 11)
    env.credit_delay = 40
    scenarios = [
        ("busy 8 to 20 cycles, segmenter always ready", lambda cycle: True, (8, 20), 3000),
        ("busy 2 to 6 cycles, one grant per two cycles", lambda cycle: cycle % 2 == 0, (2, 6), 3000),
        ("busy 1 to 30 cycles, random backpressure", lambda cycle: env.rng.random() < 0.6, (1, 30), 3000),
    ]
    for index, (name, ready, (low, high), grants) in enumerate(scenarios):
        dut._log.info("scenario: %s", name)
        qpns = spread_qpns(env.rng, 12)
        weights = {qpn: (1, 4, 16)[position % 3] for position, qpn in enumerate(qpns)}
        env.grant_ready = ready
        env.busy_delay = lambda qpn, low=low, high=high: env.rng.randint(low, high)
        env.wrr = WrrModel(weights)
        await bring_up(env, weights)
        dut.enable.value = 1
        await env.until(lambda: env.packet_grants >= grants, 40 * grants, "grants")
        await env.drain(weights)
        env.wrr.check_shares(dut._log)
        assert env.wrr.rounds >= grants // sum(weights.values()) - 1
        env.wrr = None
        env.check_credits()
        if index + 1 < len(scenarios):
            await env.reset()


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_wrr_many_qps(dut):
    """Shares hold with 96 QPs, eight packets per WQE and has-work gaps between WQEs."""
    env = await make_env(dut, 12)
    env.credit_delay = 200
    qpns = spread_qpns(env.rng, 96)
    weights = {qpn: (1, 4, 16)[position % 3] for position, qpn in enumerate(qpns)}
    env.grant_ready = lambda cycle: cycle % 2 == 0
    env.busy_delay = lambda qpn: env.rng.randint(3, 12)
    env.wrr = WrrModel(weights)
    await bring_up(env, weights, packets_per_wqe=8)
    dut.enable.value = 1
    await env.until(lambda: env.packet_grants >= 6000, 60000, "grants")
    await env.drain(weights)
    env.wrr.check_shares(dut._log)
    env.wrr = None
    env.check_credits()


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_grant_rate(dut):
    """Several eligible QPs get at least one packet grant every two cycles."""
    env = await make_env(dut, 13)
    env.credit_delay = 100
    for count, busy in ((16, 10), (8, 3), (32, 25)):
        qpns = spread_qpns(env.rng, count)
        env.busy_delay = lambda qpn, busy=busy: busy
        await bring_up(env, {qpn: 16 for qpn in qpns})
        dut.enable.value = 1
        await env.cycles(100)
        start_cycle, start_grants = env.cycle, env.packet_grants
        await env.cycles(2000)
        rate = (env.packet_grants - start_grants) / (env.cycle - start_cycle)
        dut._log.info("%d QPs busy %d cycles: %.3f grants per cycle", count, busy, rate)
        assert rate >= 0.5, f"grant rate {rate:.3f} with {count} QPs"
        await env.drain(qpns)
        env.check_credits()
        await env.reset()


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_hold_offsets(dut):
    """A hold on every cycle offset around a grant is never passed by a grant (R6)."""
    env = await make_env(dut, 14)
    env.credit_delay = 20
    busy = 6
    env.busy_delay = lambda qpn: busy
    dut.enable.value = 1
    stalls = [("ready", lambda cycle: True), ("stalled", lambda cycle: cycle % 3 != 0)]
    slipped = {}
    for owner in (RTX, REGS):
        for stall_name, ready in stalls:
            env.grant_ready = ready
            for offset in range(-busy - 1, 12):
                for background in (False, True):
                    qpn = env.rng.randrange(NUM_QP)
                    others = [other for other in spread_qpns(env.rng, 4) if other != qpn] if background else []
                    await bring_up(env, {qpn: 16, **{other: 1 for other in others}})
                    armed = {}

                    def arm(cycle, granted, qpn=qpn, offset=offset, armed=armed):
                        if granted == qpn and not armed:
                            armed["at"] = cycle + busy + offset
                            env.hold(owner, qpn, True, at=armed["at"])

                    env.on_grant = arm
                    await env.until(lambda: env.qps[qpn].hold[owner] == "acked", 400, "hold acknowledgement")
                    env.on_grant = None
                    slipped[owner, stall_name, offset, background] = env.qps[qpn].hold_slip[owner]
                    await env.cycles(30)
                    assert env.qps[qpn].hold[owner] == "acked"
                    env.hold(owner, qpn, False)
                    before = sum(1 for _, granted in env.grants if granted == qpn)
                    await env.until(
                        lambda: sum(1 for _, granted in env.grants if granted == qpn) > before,
                        200,
                        "grants after the release",
                    )
                    await env.drain([qpn] + others)
                    dut.enable.value = 1
    assert len(env.hold_acks) == 2 * len(stalls) * (busy + 13) * 2

    # the sweep crosses the picker: early holds stop the next grant, late ones let it through
    for owner in (RTX, REGS):
        for stall_name, _ in stalls:
            outcome = [slipped[owner, stall_name, offset, False] for offset in range(-busy - 1, 12)]
            dut._log.info("%s %s: grant let through at offsets %s", OWNER_NAMES[owner], stall_name, outcome)
            assert 0 in outcome and 1 in outcome
            if stall_name == "ready":
                assert outcome.count(1) == 1, "a hold in the cycle of the grant decision must cancel the grant"


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_hold_owners(dut):
    """Each owner has its own hold bit and gets exactly one acknowledgement per hold (R7)."""
    env = await make_env(dut, 15)
    env.credit_delay = 20
    env.busy_delay = lambda qpn: env.rng.randint(2, 9)
    env.grant_ready = lambda cycle: env.rng.random() < 0.7
    qpns = spread_qpns(env.rng, 24)
    await bring_up(env, {qpn: 4 for qpn in qpns})
    dut.enable.value = 1
    await env.cycles(50)

    for first, second in ((RTX, REGS), (REGS, RTX)):
        qpn = env.rng.choice(qpns)
        env.hold(first, qpn, True)
        await env.until(lambda: env.qps[qpn].hold[first] == "acked", 200, "first owner's acknowledgement")
        env.hold(second, qpn, True)
        await env.until(lambda: env.qps[qpn].hold[second] == "acked", 200, "second owner's acknowledgement")
        env.hold(first, qpn, False)
        granted = len(env.grants)
        await env.cycles(60)
        assert all(granted_qpn != qpn for _, granted_qpn in env.grants[granted:]), "granted while one owner holds"
        env.hold(second, qpn, False)
        await env.until(lambda: any(q == qpn for _, q in env.grants[granted:]), 200, "grants after both releases")

    # many QPs held at once by each owner
    held = {RTX: qpns[:10], REGS: qpns[6:16]}
    for owner, owned in held.items():
        for position, qpn in enumerate(owned):
            env.hold(owner, qpn, True, at=env.cycle + position)
    acks_before = len(env.hold_acks)
    await env.until(
        lambda: all(env.qps[qpn].hold[owner] == "acked" for owner, owned in held.items() for qpn in owned),
        800,
        "all acknowledgements",
    )
    await env.cycles(100)
    assert len(env.hold_acks) - acks_before == 20, "each hold is acknowledged exactly once"
    granted = len(env.grants)
    await env.cycles(100)
    assert all(qpn not in qpns[:16] for _, qpn in env.grants[granted:])
    for owner, owned in held.items():
        for qpn in owned:
            env.hold(owner, qpn, False)

    # a release before the acknowledgement cancels it
    qpn = qpns[20]
    env.hold(RTX, qpn, True)
    env.hold(RTX, qpn, False, at=env.cycle + 1)
    acks_before = len(env.hold_acks)
    await env.cycles(60)
    assert len(env.hold_acks) == acks_before, "acknowledged a hold that was released"

    await env.drain(qpns)
    env.check_credits()


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_credits(dut):
    """Credits are taken at grant, answered as min(want, free) and returned to exactly 4,096."""
    env = await make_env(dut, 16)
    env.busy_delay = lambda qpn: 2
    qpns = spread_qpns(env.rng, 8)
    await bring_up(env, {qpn: 16 for qpn in qpns})
    dut.enable.value = 1

    # exhaustion: grants stop at zero and resume for exactly what comes back
    await env.until(lambda: env.packet_grants >= CREDITS, 20 * CREDITS, "all credits spent")
    await env.cycles(100)
    assert env.packet_grants == CREDITS, f"{env.packet_grants} grants from {CREDITS} credits"
    assert int(dut.credit_free.value) == 0
    env.request_credits(200)
    await env.cycles(10)
    env.return_credits(5)
    await env.cycles(100)
    assert env.packet_grants == CREDITS + 5
    env.check_credits()

    # requests and returns racing with grants
    env.return_credits(300)
    await env.cycles(3)
    for _ in range(400):
        if env.rng.random() < 0.3:
            env.return_credits(env.rng.randint(1, 12))
        if env.rng.random() < 0.1 and not env.cred_requests and env.cred_req.idle():
            env.request_credits(env.rng.randint(0, 255))
        await env.cycles(1)
    await env.drain(qpns)
    env.check_credits()

    # return everything: the count ends at exactly the total
    outstanding = CREDITS - int(dut.credit_free.value)
    while outstanding:
        chunk = min(outstanding, env.rng.randint(1, CREDITS))
        env.return_credits(chunk)
        outstanding -= chunk
    await env.settle()
    env.check_credits()
    assert int(dut.credit_free.value) == CREDITS
    env.request_credits(255)
    await env.cycles(4)
    assert int(dut.credit_free.value) == CREDITS - 255


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_fetch_fairness(dut):
    """The fetch picker serves fetch-needed QPs round robin, one request at a time."""
    env = await make_env(dut, 17)
    env.fetch_ready = lambda cycle: env.rng.random() < 0.6
    env.fetch_delay = lambda qpn: env.rng.randint(1, 6)
    qpns = spread_qpns(env.rng, 40)
    rounds = 30
    for position, qpn in enumerate(qpns):
        env.want_fetches(qpn, rounds, at=position)

    served = {qpn: 0 for qpn in qpns}
    checked = 0
    while any(env.qps[qpn].fetches_wanted for qpn in qpns):
        await env.cycles(1)
        for _, qpn in env.fetches[checked:]:
            served[qpn] += 1
            spread = max(served.values()) - min(served.values())
            assert spread <= 2, f"fetch counts spread by {spread}: {served}"
        checked = len(env.fetches)
        assert env.cycle < 40 * rounds * len(qpns), "fetches stalled"
    assert all(count == rounds for count in served.values())

    # repeated needs coalesce into one request
    env.fetch_ready = lambda cycle: False
    qpn = qpns[0]
    for step in range(5):
        env.want_fetches(qpn, 0, at=env.cycle + step)
    env.qps[qpn].fetches_wanted = 1
    await env.cycles(20)
    env.fetch_ready = lambda cycle: True
    await env.cycles(20)
    assert env.fetches[-1][1] == qpn and len(env.fetches) == checked + 1, "needs of one QP did not coalesce"
    await env.until(lambda: not int(dut.active.value), 20, "idle after fetches")


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_unblock_refetch(dut):
    """Retransmit blocks reach the prefetch unit, fetches of blocked QPs still leave, and a block clear asks for
    a fetch of its QP."""
    env = await make_env(dut, 23)
    qpns = spread_qpns(env.rng, 6)
    for position, qpn in enumerate(qpns):
        env.set_block(qpn, True, at=env.cycle + position)
    await env.cycles(len(qpns) + 4)
    assert int(dut.rtx_blocked.value) == sum(1 << qpn for qpn in qpns), "block bitmap not passed on"
    assert not env.fetches, "fetch request without a need"

    # the prefetch unit, not the picker, holds back the fetches of a blocked QP
    env.want_fetches(qpns[0], 1)
    await env.until(lambda: len(env.fetches) == 1, 20, "fetch request of a blocked QP")

    # each clear asks for one fetch
    for position, qpn in enumerate(qpns):
        env.set_block(qpn, False, at=env.cycle + position)
    await env.until(lambda: len(env.fetches) == 1 + len(qpns), 200, "fetch requests after the clears")
    assert sorted(qpn for _, qpn in env.fetches[1:]) == qpns, f"fetches {env.fetches}"
    assert int(dut.rtx_blocked.value) == 0, "block bitmap not cleared"

    # a clear coalesces with a waiting need, and a Read gate clear asks for nothing
    env.fetch_ready = lambda cycle: False
    qpn = qpns[1]
    env.want_fetches(qpn, 1)
    env.set_block(qpn, False, at=env.cycle + 2)
    env.gate(qpns[2])
    env.clear_gate(qpns[2], at=env.cycle + 3)
    await env.cycles(20)
    env.fetch_ready = lambda cycle: True
    await env.cycles(20)
    assert len(env.fetches) == 2 + len(qpns) and env.fetches[-1][1] == qpn, f"fetches {env.fetches[-3:]}"
    await env.until(lambda: not int(dut.active.value), 20, "idle after fetches")


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_random_traffic(dut):
    """Holds, blocks, weight writes, credits and work changes at random, with every check on."""
    env = await make_env(dut, 18)
    env.credit_delay = 300
    env.grant_ready = lambda cycle: env.rng.random() < 0.7
    env.fetch_ready = lambda cycle: env.rng.random() < 0.5
    env.busy_delay = lambda qpn: env.rng.randint(1, 15)
    qpns = spread_qpns(env.rng, 64)
    await bring_up(env, {qpn: env.rng.randint(1, 16) for qpn in qpns}, wqes=0)
    dut.enable.value = 1
    rng = env.rng
    for step in range(20000):
        qpn = rng.choice(qpns)
        qp = env.qps[qpn]
        roll = rng.random()
        if roll < 0.03 and qp.wqes == 0:
            env.post(qpn, rng.randint(1, 6), rng.randint(1, 4))
        elif roll < 0.035:
            owner = rng.choice((RTX, REGS))
            if qp.hold[owner] is None:
                env.hold(owner, qpn, True)
            elif qp.hold[owner] == "acked":
                env.hold(owner, qpn, False)
        elif roll < 0.037:
            env.set_block(qpn, not qp.blocked_rtx)
        elif roll < 0.038 and not qp.outstanding and qp.hold[REGS] == "acked":
            blocked = rng.random() < 0.3
            env.cfg.push(env.cycle, qpn=qpn, weight=rng.randrange(16), weight_wr=0, blocked=int(blocked))
        elif roll < 0.05 and not env.cred_requests and env.cred_req.idle():
            env.request_credits(rng.randint(0, 40))
        elif roll < 0.055:
            env.want_fetches(qpn, rng.randint(1, 3))
        if step % 5000 == 4999:
            dut.enable.value = 0
            await env.cycles(rng.randint(1, 40))
            dut.enable.value = 1
        await env.cycles(1)

    for qpn in qpns:
        qp = env.qps[qpn]
        for owner in (RTX, REGS):
            if qp.hold[owner] is not None:
                await env.until(lambda qp=qp, owner=owner: qp.hold[owner] == "acked", 200, "late acknowledgement")
                env.hold(owner, qpn, False)
        if qp.blocked_rtx:
            env.set_block(qpn, False)
    await env.drain(qpns, 5000)
    env.check_credits()
    dut._log.info(
        "%d packet grants, %d hold acknowledgements, %d fetches", env.packet_grants, len(env.hold_acks), len(env.fetches)
    )
    assert env.packet_grants > 2000 and len(env.hold_acks) > 50


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_idle_and_reset(dut):
    """Idle within 16 cycles with no RAM access, and a reset in mid-traffic clears everything."""
    env = await make_env(dut, 19)
    env.busy_delay = lambda qpn: env.rng.randint(2, 8)
    qpns = spread_qpns(env.rng, 16)
    await bring_up(env, {qpn: env.rng.randint(1, 16) for qpn in qpns}, wqes=20, packets_per_wqe=2)
    for qpn in qpns:
        env.want_fetches(qpn, 3)
    dut.enable.value = 1
    await env.until(lambda: all(env.qps[qpn].wqes == 0 for qpn in qpns), 20000, "traffic to drain")
    await env.until(env.quiet, 200, "last check-in")
    quiet_at = env.cycle
    await env.cycles(16)
    await ReadOnly()
    assert not int(dut.active.value), "active 16 cycles after the last input"
    await RisingEdge(dut.clk)
    await env.cycles(50)
    idle_cycles = [cycle for cycle in range(quiet_at + 16, env.cycle)]
    assert not any(env.active_history.get(cycle, 0) for cycle in idle_cycles)
    assert not any(env.ram_history.get(cycle, 0) for cycle in idle_cycles), "RAM enabled while idle"
    env.check_credits()

    # reset in the middle of traffic
    for qpn in qpns:
        env.post(qpn, math.inf)
        env.want_fetches(qpn, 2)
    env.hold(RTX, qpns[0], True)
    await env.cycles(300)
    assert env.packet_grants > 0

    # inputs in the first cycle after reset are taken
    def first_inputs():
        env.configure(qpns[1], 2)
        env.want_fetches(qpns[2], 1)

    await env.reset(3, first_inputs)
    await ReadOnly()
    assert int(dut.credit_free.value) == CREDITS
    assert not int(dut.grant_valid.value) and not int(dut.fetch_req_valid.value)
    await RisingEdge(dut.clk)
    await env.until(lambda: env.fetches and env.fetches[-1][1] == qpns[2], 20, "fetch after reset")
    env.post(qpns[1], 3)
    await env.until(lambda: env.qps[qpns[1]].wqes == 0, 200, "grants after reset")
    assert env.packet_grants == 3 and not env.hold_acks
    await env.settle()
    env.check_credits()


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_read_gate(dut):
    """A Read limit gate stops a QP like a block until the retransmit unit clears it."""
    env = await make_env(dut, 20)
    env.credit_delay = 20
    busy = 6
    env.busy_delay = lambda qpn: busy
    env.grant_ready = lambda cycle: env.rng.random() < 0.8
    qpns = spread_qpns(env.rng, 8)
    await bring_up(env, {qpn: 4 for qpn in qpns})
    dut.enable.value = 1

    def grants_of(qpn, since):
        return sum(1 for _, granted in env.grants[since:] if granted == qpn)

    async def gate_after_grant(qpn, offset):
        armed = {}

        def arm(cycle, granted):
            if granted == qpn and not armed:
                armed["at"] = cycle + offset
                env.gate(qpn, at=armed["at"])

        env.on_grant = arm
        await env.until(lambda: env.qps[qpn].gated, 400, "gate set")
        env.on_grant = None

    async def expect_stopped(qpn, cycles=60):
        since = len(env.grants)
        await env.cycles(cycles)
        assert grants_of(qpn, since) == 0, f"QP {qpn} granted while stopped"
        assert len(env.grants) > since, "other QPs stopped too"

    async def expect_resumed(qpn):
        since = len(env.grants)
        await env.until(lambda: grants_of(qpn, since) > 0, 300, f"grants of QP {qpn} to resume")

    # set at every offset inside the grant's busy time, then clear
    for offset in range(busy + 1):
        qpn = env.rng.choice(qpns)
        await gate_after_grant(qpn, offset)
        await expect_stopped(qpn)
        env.clear_gate(qpn)
        await expect_resumed(qpn)

    # set in the cycles after check-in, across the grant decision
    slipped = []
    for offset in range(busy + 1, busy + 8):
        qpn = env.rng.choice(qpns)
        await gate_after_grant(qpn, offset)
        slipped.append(env.qps[qpn].block_slip)
        await env.cycles(10)
        await expect_stopped(qpn)
        env.clear_gate(qpn)
        await expect_resumed(qpn)
    dut._log.info("gate after check-in: grant let through at offsets %s", slipped)

    # gate and hold set in one cycle, hold released first
    qpn = qpns[0]
    armed = {}

    def arm_both(cycle, granted):
        if granted == qpn and not armed:
            armed["at"] = cycle + 2
            env.gate(qpn, at=armed["at"])
            env.hold(RTX, qpn, True, at=armed["at"])

    env.on_grant = arm_both
    await env.until(lambda: env.qps[qpn].hold[RTX] == "acked", 400, "hold acknowledgement")
    env.on_grant = None
    assert env.qps[qpn].gated
    env.hold(RTX, qpn, False)
    await expect_stopped(qpn)
    env.clear_gate(qpn)
    await expect_resumed(qpn)

    # gate clear in the cycle of a hold set and a register block
    qpn = qpns[2]
    await gate_after_grant(qpn, 2)
    await env.cycles(20)
    env.clear_gate(qpn)
    env.hold(RTX, qpn, True)
    env.cfg.push(env.cycle, qpn=qpns[3], weight=3, weight_wr=0, blocked=1)
    await env.until(lambda: env.qps[qpn].hold[RTX] == "acked", 200, "hold acknowledgement")
    await expect_stopped(qpn)
    env.hold(RTX, qpn, False)
    env.cfg.push(env.cycle, qpn=qpns[3], weight=3, weight_wr=0, blocked=0)
    await expect_resumed(qpn)
    await expect_resumed(qpns[3])

    # gate set in the cycle of a block clear, and block set with the gate set
    qpn = qpns[4]
    env.set_block(qpn, True)
    await env.cycles(20)
    await env.until(lambda: not env.qps[qpn].outstanding, 100, "last check-in")
    env.set_block(qpn, False)
    env.gate(qpn)
    await expect_stopped(qpn)
    env.set_block(qpn, True)
    await env.cycles(2)
    env.clear_gate(qpn)
    await expect_stopped(qpn)
    env.set_block(qpn, False)
    await expect_resumed(qpn)

    # set and clear of one QP in one cycle: the set wins
    qpn = qpns[5]
    await gate_after_grant(qpn, 3)
    await env.cycles(20)
    env.clear_gate(qpn)
    env.gate(qpn)
    await expect_stopped(qpn)
    assert env.qps[qpn].gated
    env.clear_gate(qpn)
    await expect_resumed(qpn)

    await env.drain(qpns)
    env.check_credits()


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_enable_idle(dut):
    """With ENABLE low the scheduler is idle although QPs are eligible, and it wakes when set."""
    env = await make_env(dut, 21)
    env.credit_delay = 20
    env.busy_delay = lambda qpn: env.rng.randint(2, 8)
    qpns = spread_qpns(env.rng, 8)
    await bring_up(env, {qpn: 4 for qpn in qpns})

    async def expect_idle(cycles):
        start = env.cycle
        await env.cycles(cycles)
        assert not any(env.active_history.get(cycle, 0) for cycle in range(start, env.cycle)), (
            "active with ENABLE low"
        )
        assert env.packet_grants == granted

    # eligible QPs from the start, never enabled
    granted = env.packet_grants
    await env.until(env.quiet, 100, "bring-up to settle")
    await env.cycles(16)
    await expect_idle(50)

    # enabled: the change wakes the scheduler at once
    for _ in range(3):
        dut.enable.value = 1
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert int(dut.active.value), "no wake on ENABLE"
        await RisingEdge(dut.clk)
        await env.until(lambda: env.packet_grants > granted, 40, "grants after ENABLE")
        await env.cycles(env.rng.randint(20, 200))
        dut.enable.value = 0
        await env.until(env.quiet, 200, "grants to check in")
        await env.cycles(16)
        assert any(env.qps[qpn].has_work for qpn in qpns)
        granted = env.packet_grants
        await expect_idle(50)

    dut.enable.value = 1
    await env.cycles(100)
    await env.drain(qpns)
    env.check_credits()
