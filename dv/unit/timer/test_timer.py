# =============================================================================
# test_timer.py : per-QP ACK and RNR timers of the retransmit unit
# =============================================================================

import random
from collections import deque
from fractions import Fraction

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

TOPLEVEL = "lyr_rtx_timer"
SOURCES = [
    "rtl/lyr_pkg.sv",
    "rtl/lyr_ram_1p.sv",
    "rtl/lyr_rtx_timer.sv",
]

# -----------------------------------------------------------------------------
# Constants
# -----------------------------------------------------------------------------

NUM_QP = 1024
WORDS = 32
PERIOD_PS = 1740
QPN_W = 10
OP_W = 2
CODE_W = 5

TMR_DISARM = 0
TMR_ACK = 1
TMR_RNR = 2
KIND_NAMES = {TMR_ACK: "ACK", TMR_RNR: "RNR"}

TICK_US = Fraction("1.024")
ACK_BASE_TICKS = 4

# InfiniBand RNR NAK timer field, delay in milliseconds
RNR_MS = [
    "655.36", "0.01", "0.02", "0.03", "0.04", "0.06", "0.08", "0.12",
    "0.16", "0.24", "0.32", "0.48", "0.64", "0.96", "1.28", "1.92",
    "2.56", "3.84", "5.12", "7.68", "10.24", "15.36", "20.48", "30.72",
    "40.96", "61.44", "81.92", "122.88", "163.84", "245.76", "327.68", "491.52",
]


def ceil_div(value, divisor):
    return -(-value // divisor)


def delay_ticks(kind, code):
    if kind == TMR_ACK:
        return ACK_BASE_TICKS << code
    microseconds = Fraction(RNR_MS[code]) * 1000
    return ceil_div(microseconds.numerator * TICK_US.denominator, microseconds.denominator * TICK_US.numerator)


def round_cycles(armed):
    """One scan round: a read every four cycles and a search and load per word."""
    return 4 * armed + 2 * WORDS + 4


# -----------------------------------------------------------------------------
# Reference model
# -----------------------------------------------------------------------------


class Command:
    def __init__(self, cycle, qpn, op, code, stalls):
        self.cycle = cycle
        self.qpn = qpn
        self.op = op
        self.code = code
        self.stalls = stalls
        self.fired = False


class TimerEnv:
    def __init__(self, dut, seed, prescale):
        self.dut = dut
        self.log = dut._log
        self.rng = random.Random(seed)
        self.cycle = 0
        self.prescale = prescale
        self.prescale_changes = [(0, prescale)]
        self.queue = deque()
        self.fire_ready = lambda cycle: True
        self.latest = {}
        self.history = {}
        self.fires = []
        self.stale_fires = 0
        self.stalls = 0
        self.armed = 0
        self.max_armed = 0
        self.first_inputs = None
        self.release_cycle = None
        self.fire_start = None
        self.reset_cycles = 0
        self.active_history = {}
        self.check_upper = True

    # -- running ---------------------------------------------------------------

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, PERIOD_PS, unit="ps").start())
        dut.rst_n.value = 0
        dut.cmd_valid.value = 0
        dut.cmd.value = 0
        dut.fire_ready.value = 0
        dut.prescale.value = self.prescale
        cocotb.start_soon(self.run())
        await self.reset(4)

    async def reset(self, cycles, first_inputs=None):
        """Reset for some cycles. first_inputs() queues commands for the first cycle after release."""
        self.first_inputs = first_inputs
        self.reset_cycles = cycles
        await self.until(lambda: self.reset_cycles == 0, cycles + 4, "reset release")

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            cycle = self.cycle
            if self.reset_cycles:
                dut.rst_n.value = 0
                dut.cmd_valid.value = 0
                self.reset_cycles -= 1
                if not self.reset_cycles:
                    self.forget()
                    self.release_cycle = cycle + 1
                    if self.first_inputs is not None:
                        self.first_inputs()
                continue
            dut.rst_n.value = 1
            if self.queue:
                qpn, op, code = self.queue[0]
                dut.cmd_valid.value = 1
                dut.cmd.value = (qpn << (OP_W + CODE_W)) | (op << CODE_W) | code
            else:
                dut.cmd_valid.value = 0
            ready = bool(self.fire_ready(cycle))
            dut.fire_ready.value = int(ready)
            await ReadOnly()
            self.sample(cycle, ready)

    def forget(self):
        self.queue.clear()
        self.latest = {}
        self.history = {}
        self.armed = 0
        self.fire_start = None

    def sample(self, cycle, ready):
        dut = self.dut
        self.active_history[cycle] = int(dut.active.value)
        accepted = self.queue and int(dut.cmd_ready.value)
        fire_valid = int(dut.fire_valid.value)
        if fire_valid and self.fire_start is None:
            self.fire_start = cycle
        if accepted or (fire_valid and not ready):
            self.stalls += 1
        if fire_valid and ready:
            value = int(dut.fire.value)
            self.fired(self.fire_start, value >> OP_W, value & ((1 << OP_W) - 1))
            self.fire_start = None
        if accepted:
            qpn, op, code = self.queue.popleft()
            command = Command(cycle, qpn, op, code, self.stalls)
            previous = self.latest.get(qpn)
            if previous is not None and previous.op != TMR_DISARM and not previous.fired:
                self.armed -= 1
            if op != TMR_DISARM:
                self.armed += 1
            self.latest[qpn] = command
            self.history.setdefault(qpn, []).append(command)
        self.max_armed = max(self.max_armed, self.armed)

    # -- model -----------------------------------------------------------------

    def prescale_range(self, first, last):
        """A new prescale applies from the next tick, so the value before the arming counts too."""
        values = [value for start, value in self.prescale_changes if first <= start <= last]
        values += [value for start, value in self.prescale_changes if start <= first][-2:]
        values = [max(value, 1) for value in values]
        return min(values), max(values)

    def fired(self, start, qpn, kind):
        where = f"fire of QP {qpn} valid from cycle {start}"
        earlier = [command for command in self.history.get(qpn, []) if command.cycle < start]
        assert earlier, f"{where}: QP never armed"
        command = earlier[-1]
        if command is not self.latest[qpn]:
            # a command taken while the fire was on the port: the consumer drops it
            self.stale_fires += 1
        assert command.op != TMR_DISARM, f"{where}: QP disarmed at cycle {command.cycle}"
        assert not command.fired, f"{where}: arming of cycle {command.cycle} fired twice"
        assert kind == command.op, f"{where}: kind {kind}, armed as {command.op}"
        command.fired = True
        if command is self.latest[qpn]:
            self.armed -= 1
        ticks = delay_ticks(command.op, command.code)
        low_prescale, high_prescale = self.prescale_range(command.cycle, start)
        elapsed = start - command.cycle
        assert elapsed >= ticks * low_prescale, (
            f"{where}: {KIND_NAMES[kind]} code {command.code} fired after {elapsed} cycles, "
            f"before its {ticks} ticks of {low_prescale} cycles"
        )
        if self.check_upper:
            stalls = self.stalls - command.stalls
            limit = (ticks + 1) * high_prescale + 2 * round_cycles(self.max_armed) + stalls + 12
            assert elapsed <= limit, (
                f"{where}: {KIND_NAMES[kind]} code {command.code} fired after {elapsed} cycles, "
                f"{ticks} ticks of {high_prescale} cycles allow {limit}"
            )
        self.fires.append((start, qpn, kind, elapsed))

    # -- stimulus --------------------------------------------------------------

    def arm(self, qpn, kind, code):
        self.queue.append((qpn, kind, code))

    def disarm(self, qpn):
        self.queue.append((qpn, TMR_DISARM, 0))

    def set_prescale(self, value):
        self.prescale = value
        self.dut.prescale.value = value
        self.prescale_changes.append((self.cycle + 1, value))

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def until(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await RisingEdge(self.dut.clk)
        assert condition(), f"timed out after {limit} cycles waiting for {what}"

    async def wait_all_fired(self, limit):
        await self.until(lambda: not self.queue and not self.armed, limit, "every armed timer to fire")

    async def expect_idle(self, limit=12):
        await self.until(lambda: not int(self.dut.active.value), limit, "active to fall")


async def make_env(dut, seed, prescale):
    env = TimerEnv(dut, seed, prescale)
    await env.start()
    return env


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_both_kinds(dut):
    """ACK timeouts of 4 x 2^code ticks and short RNR delays fire once, with their own kind."""
    env = await make_env(dut, 1, prescale=3)
    for code in range(12):
        env.arm(code, TMR_ACK, code)
    for code in range(1, 13):
        env.arm(512 + 3 * code, TMR_RNR, code)
    await env.wait_all_fired(60000)
    assert len(env.fires) == 24
    kinds = {qpn: kind for _, qpn, kind, _ in env.fires}
    assert all(kinds[code] == TMR_ACK for code in range(12))
    assert all(kinds[512 + 3 * code] == TMR_RNR for code in range(1, 13))
    for _, qpn, kind, elapsed in sorted(env.fires, key=lambda fire: fire[1]):
        dut._log.info("QP %4d %s fired after %d cycles", qpn, KIND_NAMES[kind], elapsed)

    # the longest delays stay quiet and go on a disarm
    env.arm(7, TMR_ACK, 31)
    env.arm(8, TMR_RNR, 0)
    await env.cycles(3000)
    assert len(env.fires) == 24
    env.disarm(7)
    env.disarm(8)
    await env.cycles(4)
    await env.expect_idle()
    await env.cycles(200)
    assert len(env.fires) == 24


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_rnr_every_code(dut):
    """Every RNR timer field fires within its delay in ticks and one scan period after it."""
    env = await make_env(dut, 2, prescale=1)
    qpns = sorted(env.rng.sample(range(NUM_QP), 32))
    for code, qpn in enumerate(qpns):
        env.arm(qpn, TMR_RNR, code)

    # an arming whose deadline carries across the halves of the tick count
    carry_qpn = next(qpn for qpn in range(NUM_QP) if qpn not in qpns)
    await env.until(lambda: int(dut.now.value) >= (1 << 18) - 5000, 300000, "the tick count near 2^18")
    env.arm(carry_qpn, TMR_RNR, 21)
    await env.wait_all_fired(delay_ticks(TMR_RNR, 0) + 2000)
    assert any(qpn == carry_qpn for _, qpn, _, _ in env.fires)
    by_qpn = {qpn: elapsed for _, qpn, _, elapsed in env.fires}
    for code, qpn in enumerate(qpns):
        ticks = delay_ticks(TMR_RNR, code)
        dut._log.info("RNR code %2d: %6d ticks, fired after %6d cycles", code, ticks, by_qpn[qpn])
    await env.expect_idle()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_ack_long_codes(dut):
    """ACK timeouts up to code 14 at one cycle per tick."""
    env = await make_env(dut, 3, prescale=1)
    for code in range(15):
        env.arm(40 * code + 1, TMR_ACK, code)
    await env.wait_all_fired(delay_ticks(TMR_ACK, 14) + 2000)
    assert len(env.fires) == 15


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_rearm_disarm_races(dut):
    """Commands around the fire of one QP: no fire of an older arming once a command is taken."""
    env = await make_env(dut, 4, prescale=2)
    qpn = 77
    ticks = delay_ticks(TMR_ACK, 2)

    # where the fire lands with nothing else going on
    env.arm(qpn, TMR_ACK, 2)
    await env.wait_all_fired(2000)
    nominal = env.fires[-1][3]
    dut._log.info("ACK code 2 fires %d cycles after arming", nominal)

    # disarm, re-arm as ACK and re-arm as RNR at every offset around the fire
    for op in (TMR_DISARM, TMR_ACK, TMR_RNR):
        for offset in range(-12, 6):
            fires_before = len(env.fires)
            env.arm(qpn, TMR_ACK, 2)
            await env.until(lambda: not env.queue, 10, "arm accepted")
            await env.cycles(nominal + offset - 1)
            if op == TMR_DISARM:
                env.disarm(qpn)
            else:
                env.arm(qpn, op, 1)
            await env.until(lambda: not env.queue, 10, "second command accepted")
            await env.wait_all_fired(4000)
            await env.cycles(2 * ticks * 2 + 50)
            new = len(env.fires) - fires_before
            assert new <= 2, f"{new} fires for two commands"

    # a pending fire held on the port while the QP is re-armed and disarmed
    env.fire_ready = lambda cycle: False
    for second in (TMR_ACK, TMR_DISARM):
        env.arm(qpn, TMR_RNR, 1)
        await env.until(lambda: int(dut.fire_valid.value), 3000, "fire on the port")
        stale_before = env.stale_fires
        if second == TMR_DISARM:
            env.disarm(qpn)
        else:
            env.arm(qpn, TMR_ACK, 1)
        await env.until(lambda: not env.queue, 10, "command accepted")
        await env.cycles(40)
        env.fire_ready = lambda cycle: True
        await env.cycles(2)
        assert env.stale_fires == stale_before + 1, "the fire on the port was not kept"
        await env.wait_all_fired(2000)
        await env.cycles(100)
        env.fire_ready = lambda cycle: False
    env.fire_ready = lambda cycle: True

    # back-to-back commands for one QP
    sequences = [
        [(TMR_ACK, 1), (TMR_DISARM, 0)],
        [(TMR_ACK, 3), (TMR_RNR, 1)],
        [(TMR_RNR, 2), (TMR_ACK, 0)],
        [(TMR_DISARM, 0), (TMR_ACK, 1)],
        [(TMR_ACK, 0), (TMR_RNR, 1), (TMR_DISARM, 0)],
        [(TMR_ACK, 0), (TMR_DISARM, 0), (TMR_RNR, 1)],
    ]
    for gap in (0, 1, 2, 3):
        for sequence in sequences:
            for op, code in sequence:
                env.queue.append((qpn, op, code))
                if gap:
                    await env.until(lambda: not env.queue, 10, "command accepted")
                    await env.cycles(gap - 1)
            await env.wait_all_fired(4000)
            await env.cycles(200)
    await env.expect_idle()
    dut._log.info("%d fires, %d stale", len(env.fires), env.stale_fires)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_many_qps_backpressure(dut):
    """Every QP armed at once, random re-arms and disarms, and a stalling fire consumer."""
    env = await make_env(dut, 5, prescale=2)
    env.fire_ready = lambda cycle: env.rng.random() < 0.3
    order = list(range(NUM_QP))
    env.rng.shuffle(order)
    for qpn in order:
        if env.rng.random() < 0.5:
            env.arm(qpn, TMR_ACK, env.rng.randrange(6))
        else:
            env.arm(qpn, TMR_RNR, env.rng.randrange(1, 6))
    for _ in range(3000):
        roll = env.rng.random()
        qpn = env.rng.randrange(NUM_QP)
        if roll < 0.05:
            env.disarm(qpn)
        elif roll < 0.15:
            env.arm(qpn, env.rng.choice((TMR_ACK, TMR_RNR)), env.rng.randrange(1, 5))
        await env.cycles(1)
    await env.wait_all_fired(400000)
    dut._log.info("%d fires, %d stale, at most %d armed", len(env.fires), env.stale_fires, env.max_armed)
    assert len(env.fires) > NUM_QP // 2 and env.max_armed == NUM_QP
    await env.cycles(4)
    await env.expect_idle()


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_tick_stops_when_idle(dut):
    """The tick counter runs only while a QP is armed, and active falls when none is."""
    env = await make_env(dut, 6, prescale=4)
    timer = dut
    start = int(timer.now.value)
    await env.cycles(100)
    assert int(timer.now.value) == start, "ticks with nothing armed"
    assert not any(env.active_history.get(cycle, 0) for cycle in range(env.cycle - 90, env.cycle))

    env.arm(300, TMR_RNR, 2)
    await env.until(lambda: int(timer.now.value) > start, 20, "first tick")
    await env.wait_all_fired(1000)
    await env.cycles(4)
    await env.expect_idle()
    stopped = int(timer.now.value)
    idle_from = env.cycle
    await env.cycles(200)
    assert int(timer.now.value) == stopped, "ticks after the last fire"
    assert not any(env.active_history.get(cycle, 0) for cycle in range(idle_from, env.cycle))

    # a disarm with nothing else armed stops it too
    env.arm(301, TMR_ACK, 5)
    await env.cycles(100)
    env.disarm(301)
    await env.cycles(4)
    await env.expect_idle()
    stopped = int(timer.now.value)
    await env.cycles(100)
    assert int(timer.now.value) == stopped
    assert len(env.fires) == 1


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_prescale_changes(dut):
    """Tick spacing follows TICK_PRESCALE, zero counts as one, and a change applies to armed timers."""
    env = await make_env(dut, 7, prescale=0)
    timer = dut
    env.arm(5, TMR_ACK, 20)
    await env.cycles(10)
    for prescale, spacing in ((0, 1), (1, 1), (2, 2), (7, 7), (589, 589)):
        env.set_prescale(prescale)
        await env.cycles(2 * max(spacing, 4))
        ticks = []
        while len(ticks) < 4:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(timer.tick.value):
                ticks.append(env.cycle)
        gaps = {later - earlier for earlier, later in zip(ticks, ticks[1:])}
        assert gaps == {spacing}, f"prescale {prescale}: tick gaps {gaps}"
        await RisingEdge(dut.clk)
    env.disarm(5)

    # armed timers across changes keep the bounds of the slowest and fastest tick
    env.set_prescale(6)
    for code in range(1, 6):
        env.arm(100 + code, TMR_RNR, code)
        env.arm(200 + code, TMR_ACK, code)
    await env.cycles(120)
    env.set_prescale(2)
    await env.cycles(300)
    env.set_prescale(9)
    await env.wait_all_fired(20000)

    # the reset value gives ticks of 1.024 us
    env.set_prescale(589)
    env.arm(9, TMR_RNR, 1)
    await env.wait_all_fired(20000)
    elapsed = env.fires[-1][3]
    assert 10 * 589 <= elapsed <= 11 * 589 + 2 * round_cycles(env.max_armed) + 12
    await env.expect_idle()


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_reset_mid_traffic(dut):
    """A reset drops every timer, and a command in the first cycle after it waits a cycle."""
    env = await make_env(dut, 8, prescale=1)
    for qpn in range(0, NUM_QP, 5):
        env.arm(qpn, TMR_ACK, env.rng.randrange(3, 6))
    await env.cycles(400)
    assert env.fires
    fires_before = len(env.fires)
    await env.reset(3, lambda: env.arm(9, TMR_RNR, 1))
    await env.wait_all_fired(400)
    command = env.history[9][0]
    assert command.cycle == env.release_cycle + 1, "the first command after reset is taken one cycle late"
    assert len(env.fires) == fires_before + 1 and env.fires[-1][1] == 9
    await env.cycles(4)
    await env.expect_idle()
