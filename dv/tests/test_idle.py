# =============================================================================
# test_idle.py : clock and RAM enables after each kind of traffic
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

from tb import layouts as L
from tb.env import Env
from tb.layouts import Record
from tb.model import psn_add
from tb.system import flush_on_error, forget_qp, remote_error, wait_requests

IDLE_TARGET = 16
QUIET = 300

# RAM wrapper modules and their enables
RAM_ENABLES = {
    "lyr_ram_1p": ("ce",),
    "lyr_ram_1r1w": ("re", "we"),
}

# valids of every port, and the APB select
PORT_SIGNALS = (
    "s_apb_psel",
    "s_axis_rec_tvalid",
    "m_axis_tx_tvalid",
    "m_axi_arvalid",
    "m_axi_rvalid",
    "m_axi_awvalid",
    "m_axi_wvalid",
    "m_axi_bvalid",
)


def find_instances(handle, path, wanted, found):
    """Every instance below handle whose module is in wanted, as (path, module, handle)."""
    for name, child in handle._items():
        if not hasattr(child, "_items") or hasattr(child, "value"):
            continue
        child_path = f"{path}.{name}"
        try:
            module = child._def_name
        except (AttributeError, NotImplementedError):
            module = None
        if module in wanted:
            found.append((child_path, module, child))
        else:
            find_instances(child, child_path, wanted, found)
    return found


class IdleProbe:
    """Tracks, mid-cycle, the last port activity and the last cycle with any enable high."""

    def __init__(self, dut, cycle):
        self.dut = dut
        self.cycle = cycle
        self.enables = [("unit_clk_en", dut.unit_clk_en)]
        self.rams = find_instances(dut, "dut", RAM_ENABLES, [])
        for path, module, ram in self.rams:
            for port in RAM_ENABLES[module]:
                self.enables.append((f"{path}.{port}", getattr(ram, port)))
        self.ports = [(name, getattr(dut, name)) for name in PORT_SIGNALS]
        self.last_port = 0
        self.last_port_names = set()
        self.last_busy = 0
        self.busy_names = set()
        self.ever_busy = set()
        self._task = cocotb.start_soon(self._run())

    def stop(self):
        self._task.cancel()

    async def _run(self):
        while True:
            await FallingEdge(self.dut.clk)
            now = self.cycle()
            active = [name for name, signal in self.ports if high(signal)]
            if active:
                self.last_port = now
                self.last_port_names = set(active)
            busy = [name for name, signal in self.enables if high(signal)]
            if busy:
                self.last_busy = now
                self.busy_names = set(busy)
                self.ever_busy.update(busy)
                if "unit_clk_en" in self.busy_names:
                    self.busy_names.add(f"unit_clk_en bits {self.dut.unit_clk_en.value}")


def high(signal):
    value = signal.value
    return not value.is_resolvable or int(value) != 0


async def measure(env, probe, kind, figures, start):
    """After the traffic of one kind has finished, wait with every port quiet and report the
    cycles from the last port activity to the first cycle with every enable low."""
    env.stop_polling()
    await ClockCycles(env.dut.clk, QUIET)
    figure = max(probe.last_busy + 1, probe.last_port) - probe.last_port
    figures[kind] = (figure, ", ".join(sorted(probe.last_port_names)))
    if probe.last_busy < start:
        env.checker.fault(f"{kind}: no enable was seen high, so the probe is not working")
    if env.cycle() - probe.last_port < QUIET // 2:
        env.checker.fault(f"{kind}: a port was still active {env.cycle() - probe.last_port} cycles ago")
    elif probe.last_busy >= env.cycle() - QUIET // 2:
        env.checker.fault(f"{kind}: {', '.join(sorted(probe.busy_names))} still enabled with every port quiet")
    elif figure > IDLE_TARGET:
        env.checker.fault(
            f"{kind}: enables low {figure} cycles after the last port activity, target {IDLE_TARGET} "
            f"(last: {', '.join(sorted(probe.busy_names))})"
        )
    env.resume_polling()


# -----------------------------------------------------------------------------
# Traffic of each kind
# -----------------------------------------------------------------------------


async def requests(env):
    for index in range(12):
        await env.post(1 + index % 2, env.send_wqe(env.rng.randrange(0, 1500), pieces=2))
        await env.post(1 + index % 2, env.write_wqe(env.rng.randrange(0, L.MAX_INLINE + 1), inline=index % 3 == 0))
    await env.wait_done(budget=60000)


async def read_requests(env):
    for index in range(6):
        await env.post(1 + index % 2, env.read_wqe(env.rng.randrange(0, 3000)))
    await env.wait_done(budget=60000)


async def ack_builds(env):
    for _ in range(10):
        await env.responder.build_ack(env.rng.choice((1, 2)), env.rng.randrange(1 << 24), env.rng.randrange(1 << 24))
    await env.wait_done(budget=40000)


async def read_response_builds(env):
    for _ in range(4):
        source = env.buffer(2000, offset=env.rng.randrange(64))
        await env.responder.build_read(2, env.rng.randrange(1 << 24), 3, source.addr, 2000, source.lkey)
    await env.wait_done(budget=40000)


async def records(env):
    """Records with no effect: an ACK out of the window, a Read response report and unknown types."""
    for record in (Record(L.REC_ACK, qpn=1, psn=3, syndrome=L.SYN_ACK),
                   Record(L.REC_READ_RSP, qpn=1, psn=7, syndrome=L.SYN_ACK, bth_opcode=0x10),
                   Record(7, qpn=5),
                   Record(0xFF, qpn=1)):
        await env.accepted(env.records.send(record))


async def nak_record(env):
    """A sequence error NAK outside the window, which holds the QP and is then dropped."""
    await env.accepted(env.records.send(Record(L.REC_ACK, qpn=2, psn=9, syndrome=L.SYN_NAK_SEQ)))


async def nak_rewind(env):
    """A four-packet Send whose last packet is NAKed with a sequence error and sent again."""
    state = env.qps[1]
    env.peer.faults.nak[(1, psn_add(state.wire_psn, 3))] = L.SYN_NAK_SEQ
    await env.post(1, env.send_wqe(2000, pieces=2))
    await env.wait_done(budget=60000)
    if env.peer.faults.nak:
        env.checker.fault("the NAKed packet was never sent")


async def access_flush(env):
    """A remote access error NAK inside a Write flushes the rest of the QP."""
    await remote_error(env, 1, L.SYN_NAK_ACCESS)
    await env.wait_done(budget=60000)


async def modify_to_error(env):
    """MODIFY to ERROR with WQEs sent and not acknowledged and WQEs not yet sent."""
    env.peer.hold()
    for index in range(6):
        await env.post(2, env.send_wqe(env.rng.randrange(0, 1500), pieces=2))
    await wait_requests(env, 2, env.model.qps[2].sent_packets + 3)
    await flush_on_error(env, 2)
    env.peer.release()
    await env.wait_done(budget=60000)


async def qp_reset(env):
    """MODIFY to RESET with work outstanding, then a context WRITE and traffic on the QP."""
    env.peer.hold()
    for index in range(6):
        await env.post(1, env.write_wqe(env.rng.randrange(0, 1500), pieces=2))
    await wait_requests(env, 1, env.model.qps[1].sent_packets + 3)
    await env.qp_command(1, L.QP_CMD_MODIFY, L.QPS_RESET)
    await ClockCycles(env.dut.clk, 300)
    forget_qp(env, 1)
    env.peer.release()
    await env.wait_done(budget=60000)


async def traffic_after_reset(env):
    await env.add_qp(1, pmtu=2)
    for index in range(4):
        await env.post(1, env.send_wqe(env.rng.randrange(0, 1500), pieces=2))
    await env.wait_done(budget=60000)


async def disabled_with_work(env):
    """CTRL.ENABLE low while both QPs have WQEs fetched and waiting."""
    await env.write(L.REG_CTRL, 0)
    for index in range(8):
        await env.post(1 + index % 2, env.send_wqe(env.rng.randrange(0, 1500), pieces=2), ring=False)
    await env.doorbell(1)
    await env.doorbell(2)
    await ClockCycles(env.dut.clk, 400)


async def enabled_again(env):
    await env.write(L.REG_CTRL, 1)
    await env.wait_done(budget=60000)


async def register_read(env):
    await env.read(L.REG_ID)


async def run_phases(dut, seed, phases, name):
    """Each phase's traffic, followed by a quiet spell in which every unit clock enable and RAM
    enable must fall within 16 cycles of the last port activity."""
    env = Env(dut, seed=seed)
    await env.start()
    for qpn in (1, 2):
        await env.add_qp(qpn, pmtu=2)
    await env.mark_setup_done()
    probe = IdleProbe(dut, env.cycle)
    env.log.info(
        "probing unit_clk_en (%d bits) and %d RAM wrapper instances: %s",
        len(dut.unit_clk_en),
        len(probe.rams),
        ", ".join(f"{path[4:]} ({module})" for path, module, _ in probe.rams),
    )
    if not probe.rams:
        env.checker.fault("no RAM wrapper instance found under the DUT")

    figures = {}
    for kind, traffic in phases:
        start = env.cycle()
        await traffic(env)
        await measure(env, probe, kind, figures, start)
    probe.stop()

    for kind, (figure, last) in figures.items():
        env.log.info("idle after %-21s every enable low %d cycles after the last port activity (%s)",
                     kind, figure, last)
    env.log.info("%d of %d enables were seen high: %s", len(probe.ever_busy), len(probe.enables),
                 ", ".join(sorted(probe.ever_busy)))
    await env.finish(name, dissect_capture=False)


@cocotb.test()
async def test_idle(dut):
    """Requests, Read requests, ACK and Read response builds, records and a register read."""
    phases = (
        ("requests", requests),
        ("Read requests", read_requests),
        ("ACK builds", ack_builds),
        ("Read response builds", read_response_builds),
        ("records", records),
        ("register read", register_read),
    )
    await run_phases(dut, 1101, phases, "idle")


@cocotb.test()
async def test_idle_after_nak(dut):
    """A sequence error NAK that rewinds a message, and one outside the window."""
    phases = (
        ("requests", requests),
        ("NAK rewind", nak_rewind),
        ("NAK record", nak_record),
    )
    await run_phases(dut, 1102, phases, "idle_after_nak")


@cocotb.test()
async def test_idle_each_kind(dut):
    """Requests, Read requests, response builds and a sequence error NAK rewind, each measured."""
    phases = (
        ("requests", requests),
        ("Read requests", read_requests),
        ("Read response builds", read_response_builds),
        ("ACK builds", ack_builds),
        ("NAK rewind", nak_rewind),
    )
    await run_phases(dut, 1103, phases, "idle_each_kind")


@cocotb.test()
async def test_idle_after_error(dut):
    """Error flushes: a remote access NAK and a MODIFY to ERROR, each with work outstanding."""
    phases = (
        ("requests", requests),
        ("remote access flush", access_flush),
        ("MODIFY to ERROR", modify_to_error),
    )
    await run_phases(dut, 1104, phases, "idle_after_error")


@cocotb.test()
async def test_idle_after_qp_reset(dut):
    """MODIFY to RESET with work outstanding, then the QP written again and used."""
    phases = (
        ("requests", requests),
        ("QP reset", qp_reset),
        ("traffic after QP reset", traffic_after_reset),
    )
    await run_phases(dut, 1105, phases, "idle_after_qp_reset")


@cocotb.test()
async def test_idle_disabled(dut):
    """A disabled block is idle although its QPs have work."""
    phases = (
        ("CTRL.ENABLE low with work", disabled_with_work),
        ("enabled again", enabled_again),
    )
    await run_phases(dut, 1106, phases, "idle_disabled")
