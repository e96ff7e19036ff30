# =============================================================================
# test_reset.py : port behaviour in and after reset, reset under traffic
# =============================================================================

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

from tb import layouts as L
from tb.env import CLOCK_PS, Env, QpState
from tb.layouts import QpConfig, Record
from tb.mac import to_int
from tb.model import RequesterModel
from tb.system import apb_pin_access, doorbell_word, forget_qp

ACCEPT_SIGNALS = ("s_apb_pready", "s_axis_rec_tready", "m_axi_rready", "m_axi_bready")
OFFER_SIGNALS = ("m_axis_tx_tvalid", "m_axi_arvalid", "m_axi_awvalid", "m_axi_wvalid")
SYNC_STAGES = 2
IDLE_CYCLES = 100


def quiet_faults(dut, when):
    faults = []
    for name in ACCEPT_SIGNALS + OFFER_SIGNALS:
        value = getattr(dut, name).value
        if not value.is_resolvable or int(value):
            faults.append(f"{name} is {value} {when}")
    return faults


def offer_everything(dut):
    """Every input that could start a transfer is asserted."""
    dut.s_apb_psel.value = 1
    dut.s_apb_penable.value = 1
    dut.s_apb_pwrite.value = 0
    dut.s_apb_paddr.value = L.REG_ID
    dut.s_apb_pwdata.value = 0
    dut.s_apb_pstrb.value = 0xF
    dut.s_apb_pprot.value = 0
    dut.s_axis_rec_tvalid.value = 1
    dut.s_axis_rec_tdata.value = int.from_bytes(Record(L.REC_BUILD_ACK, qpn=1).encode(), "little")
    dut.m_axis_tx_tready.value = 1
    for name in ("m_axi_arready", "m_axi_awready", "m_axi_wready", "m_axi_rvalid", "m_axi_bvalid"):
        getattr(dut, name).value = 1
    for name in ("m_axi_rid", "m_axi_rdata", "m_axi_rresp", "m_axi_rlast", "m_axi_bid", "m_axi_bresp"):
        getattr(dut, name).value = 0


@cocotb.test()
async def test_ports_in_reset(dut):
    """While in reset and in the first cycle after the synchronized release no port accepts or
    offers a transfer. An APB read and a record offered in that cycle complete afterwards."""
    faults = []
    dut.rst_n.value = 0
    dut.clk.value = 0
    offer_everything(dut)
    await Timer(CLOCK_PS, "ps")
    Clock(dut.clk, CLOCK_PS, unit="ps").start(start_high=False)

    for cycle in range(20):
        await RisingEdge(dut.clk)
        if cycle > 2:
            faults += quiet_faults(dut, f"in reset, cycle {cycle}")

    # release with every input still offering
    dut.rst_n.value = 1
    for edge in range(SYNC_STAGES + 1):
        await RisingEdge(dut.clk)
        faults += quiet_faults(dut, f"at edge {edge + 1} after release")

    # only the APB read and one record stay offered; the rest goes quiet
    dut.s_apb_penable.value = 0
    dut.m_axis_tx_tready.value = 0
    for name in ("m_axi_rvalid", "m_axi_bvalid"):
        getattr(dut, name).value = 0
    await RisingEdge(dut.clk)
    dut.s_apb_penable.value = 1
    apb_done = record_done = None
    for cycle in range(50):
        await RisingEdge(dut.clk)
        if apb_done is None and to_int(dut.s_apb_pready.value):
            apb_done = cycle
            value = to_int(dut.s_apb_prdata.value)
            if value != L.ID_VALUE:
                faults.append(f"ID read in the first access after reset returned 0x{value:08x}")
            dut.s_apb_psel.value = 0
            dut.s_apb_penable.value = 0
        if record_done is None and to_int(dut.s_axis_rec_tready.value):
            record_done = cycle
            dut.s_axis_rec_tvalid.value = 0
    if apb_done is None:
        faults.append("the first APB access after reset never completed")
    if record_done is None:
        faults.append("the first record after reset was never accepted")
    dut._log.info("first APB access done %s cycles, record accepted %s cycles after the access phase",
                  apb_done, record_done)
    for fault in faults[:20]:
        dut._log.error(fault)
    assert not faults, f"{len(faults)} faults, first: {faults[0]}"


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset in the middle of traffic, then the block works from scratch with new QPs."""
    env = Env(dut, seed=901)
    await env.start()
    for qpn in (1, 2, 3):
        await env.add_qp(qpn, pmtu=2, ring_log_size=6)
    for index in range(30):
        await env.post(1 + index % 3, env.send_wqe(env.rng.randrange(1, 3000), pieces=3))
    source = env.buffer(20000)
    await env.responder.build_read(2, 5, 5, source.addr, 20000, source.lkey)
    for _ in range(400):
        if len(env.captured) >= 10:
            break
        await ClockCycles(dut.clk, 20)
    if len(env.captured) < 10:
        env.checker.fault("traffic never started before the reset")

    # reset, watching the ports go quiet
    env._stop_processes()
    dut.rst_n.value = 0
    await RisingEdge(dut.clk)
    for cycle in range(6):
        await RisingEdge(dut.clk)
        for fault in quiet_faults(dut, f"{cycle + 1} cycles into a reset under traffic"):
            env.checker.fault(fault)
    await env.reset_block(cycles=1)

    # everything again on fresh QPs, one of them reusing a number
    for qpn in (2, 7):
        await env.add_qp(qpn, pmtu=3, ring_log_size=6)
    await env.mark_setup_done()
    for index in range(20):
        await env.post((2, 7)[index % 2], env.write_wqe(env.rng.randrange(0, 3000), pieces=2))
    await env.wait_done(budget=200000)
    for address, value in ((L.REG_CREDIT_FREE, L.PSN_CREDITS), (L.REG_RSP_FREE, L.RSP_QUEUE)):
        seen = await env.read(address)
        if seen != value:
            env.checker.fault(f"register 0x{address:04x} reads {seen} after the reset and traffic")
    await env.finish("reset_mid_traffic")


@cocotb.test()
async def test_reset_repeated(dut):
    """Resets at random points of random traffic."""
    env = Env(dut, seed=902, mac="random")
    await env.start()
    for attempt in range(3):
        qpns = env.rng.sample(range(1024), 3)
        for qpn in qpns:
            await env.add_qp(qpn, pmtu=env.rng.randrange(1, 6), ring_log_size=6)
        for _ in range(15):
            await env.post(env.rng.choice(qpns), env.send_wqe(env.rng.randrange(0, 5000), pieces=2))
        await ClockCycles(dut.clk, env.rng.randrange(50, 3000))
        await env.reset_block(cycles=env.rng.randrange(1, 10))
    for qpn in (1, 2):
        await env.add_qp(qpn, pmtu=1)
    await env.mark_setup_done()
    for index in range(10):
        await env.post(1 + index % 2, env.send_wqe(env.rng.randrange(0, 1000)))
    await env.wait_done(budget=100000)
    await env.finish("reset_repeated")


@cocotb.test()
async def test_record_ready_when_idle(dut):
    """After reset and QP setup the record port is ready in each of 100 idle cycles, and an ACK
    record offered after them is accepted in its first cycle."""
    env = Env(dut, seed=906)
    await env.start()
    qpn = 3
    await env.add_qp(qpn, pmtu=2)
    await env.mark_setup_done()

    refused = []
    for cycle in range(IDLE_CYCLES):
        await RisingEdge(dut.clk)
        if not to_int(dut.s_axis_rec_tready.value):
            refused.append(cycle)
    if refused:
        env.checker.fault(f"s_axis_rec_tready low in {len(refused)} of {IDLE_CYCLES} idle cycles after setup, "
                          f"first {refused[0]}")

    pending = env.records.send(Record(L.REC_ACK, qpn=qpn, psn=env.qps[qpn].config.psn, syndrome=L.SYN_ACK))
    accepted = await env.accepted(pending)
    if accepted - pending.offer_cycle != 1:
        env.checker.fault(f"the first ACK record after idle cycles accepted {accepted - pending.offer_cycle} "
                          "cycles after it was offered, expected in its first cycle")
    await ClockCycles(dut.clk, 100)
    await env.check_counters(["ack_drop_window"])
    await env.finish("record_ready_when_idle")


# -----------------------------------------------------------------------------
# Accesses in the first cycle after each reset
# -----------------------------------------------------------------------------


def forget_everything(env):
    """The testbench side of a block reset: every QP, CQ and command is gone."""
    env.model = RequesterModel(env.glb)
    env.qps.clear()
    env.cqs.clear()
    env.dest_map.clear()
    env.peer.qps.clear()
    env.responder.commands.clear()
    env.responder.outstanding = 0
    env.responder.credit = 0
    env.responder.qp_configs.clear()
    env.baseline = None
    env.frames_at_reset = len(env.captured)
    env.completions_at_reset = env.completions


async def start_traffic(env, qpns):
    for qpn in qpns:
        await env.add_qp(qpn, pmtu=2, ring_log_size=6)
    for index in range(24):
        await env.post(qpns[index % len(qpns)], env.write_wqe(env.rng.randrange(1, 3000), pieces=3))
    source = env.buffer(12000)
    await env.responder.build_read(qpns[0], 77, 3, source.addr, 12000, source.lkey)
    for _ in range(400):
        if len(env.captured) - env.frames_at_reset >= 8:
            return
        await ClockCycles(env.dut.clk, 20)
    env.checker.fault("traffic never started")


@cocotb.test()
async def test_block_reset_first_cycle(dut):
    """rst_n in mid-traffic, with an APB read and a record offered in the first cycle after the
    synchronized release: the record is accepted one cycle later and both take effect."""
    env = Env(dut, seed=903)
    await env.start()
    await start_traffic(env, [1, 2, 3])

    # reset with frames, reads and completions in flight
    env._stop_processes()
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3)
    forget_everything(env)
    dut.rst_n.value = 1
    for edge in range(SYNC_STAGES):
        await RisingEdge(dut.clk)
        for fault in quiet_faults(dut, f"at edge {edge + 1} after a release under traffic"):
            env.checker.fault(fault)

    # the first cycle after the release: APB setup phase and an unknown record
    dut.s_apb_paddr.value = L.REG_ID
    dut.s_apb_pwrite.value = 0
    dut.s_apb_psel.value = 1
    dut.s_apb_penable.value = 0
    dut.s_axis_rec_tdata.value = int.from_bytes(Record(0x5A, qpn=1).encode(), "little")
    dut.s_axis_rec_tvalid.value = 1
    apb_edge = record_edge = None
    value = None
    for edge in range(SYNC_STAGES + 1, SYNC_STAGES + 12):
        await RisingEdge(dut.clk)
        if edge == SYNC_STAGES + 1:
            for fault in quiet_faults(dut, "in the first cycle after a release under traffic"):
                env.checker.fault(fault)
            dut.s_apb_penable.value = 1
            continue
        if record_edge is None and to_int(dut.s_axis_rec_tready.value):
            record_edge = edge
            dut.s_axis_rec_tvalid.value = 0
        if apb_edge is None and to_int(dut.s_apb_pready.value):
            apb_edge = edge
            value = to_int(dut.s_apb_prdata.value)
            dut.s_apb_psel.value = 0
            dut.s_apb_penable.value = 0
    env.log.info("after the release: record accepted at edge %s, APB read done at edge %s (setup phase up to edge %d)",
                 record_edge, apb_edge, SYNC_STAGES + 1)
    if record_edge != SYNC_STAGES + 2:
        env.checker.fault(f"record offered in the first cycle after the release accepted at edge {record_edge}, "
                          f"expected {SYNC_STAGES + 2}")
    if apb_edge is None or value != L.ID_VALUE:
        env.checker.fault(f"APB read in the first cycle after the release: done at edge {apb_edge}, data {value}")

    # the record was taken and dropped, and the block runs from scratch
    env._start_processes()
    await env.configure()
    dropped = await env.read(L.REG_CNT_REC_DROP)
    if dropped != 1:
        env.checker.fault(f"CNT_REC_DROP reads {dropped} after the record offered at the release, expected 1")
    for qpn in (2, 9):
        await env.add_qp(qpn, pmtu=3, ring_log_size=6)
    await env.mark_setup_done()
    for index in range(16):
        await env.post((2, 9)[index % 2], env.send_wqe(env.rng.randrange(0, 3000), pieces=2))
    await env.wait_done(budget=200000)
    await env.finish("block_reset_first_cycle")


async def write_with_doorbell(env, qpn, config, count=6):
    """A context WRITE of the QP with WQEs already in its new ring, and the doorbell's setup phase
    in the first cycle after the edge at which the command finished."""
    dut = env.dut
    env.stop_polling()
    await env.write(L.REG_INT_STATUS, L.INT_ALL)
    await env.write(L.REG_INT_ENABLE, L.INT_CMD_DONE)
    config.ring_base = env.host.allocator.take(64 * config.ring_slots, align=4096)
    env.host.add_ring(config.ring_base, config.ring_base + 64 * config.ring_slots)
    env.qps[qpn] = QpState(config=config, pi=config.wqe_idx, ring_base=config.ring_base, wire_psn=config.psn)
    env.dest_map[config.dest_qpn] = qpn
    env.model.add_qp(config)
    env.peer.add_qp(qpn, config.mtu, config.psn)
    env.responder.qp_configs[qpn] = config
    for index in range(count):
        await env.post(qpn, env.send_wqe(env.rng.randrange(0, 900), pieces=2), ring=False)
    image = config.image()
    for word in range(16):
        await env.write(L.REG_QP_DATA + 4 * word, (image >> (32 * word)) & 0xFFFFFFFF)
    await env.write(L.REG_QP_CMD, qpn | (L.QP_CMD_WRITE << 16))

    # CMD_DONE and irq rise at the edge at which busy clears, so irq is sampled mid-cycle and
    # the doorbell's setup phase is driven in the rest of that same cycle
    for waited in range(2000):
        await FallingEdge(dut.clk)
        if to_int(dut.irq.value):
            break
    else:
        env.checker.fault("the context WRITE never finished")
    cycles, _, error = await apb_pin_access(dut, L.REG_DOORBELL, doorbell_word(qpn, env.qps[qpn].pi))
    env.log.info("context WRITE done after %d cycles, doorbell in the next cycle took %s access cycles",
                 waited, cycles)
    if cycles is None or error:
        env.checker.fault(f"doorbell after the WRITE: PREADY after {cycles} cycles, PSLVERR {int(error)}")
    await env.write(L.REG_INT_STATUS, L.INT_ALL)
    await env.write(L.REG_INT_ENABLE, 0)
    env.resume_polling()


async def check_send_state(env, qpn):
    word = await env.read_qp(qpn)
    state = env.qps[qpn]
    if L.qpc_field(word, "wqe_idx") != state.pi or L.qpc_field(word, "psn") != state.wire_psn:
        env.checker.fault(f"QP {qpn} send state wqe_idx 0x{L.qpc_field(word, 'wqe_idx'):x} psn "
                          f"0x{L.qpc_field(word, 'psn'):x} after its traffic, expected 0x{state.pi:x} "
                          f"and 0x{state.wire_psn:x}")


@cocotb.test()
async def test_qp_write_first_cycle(dut):
    """A context WRITE of an unused QP while others send, and a doorbell in the first cycle after it."""
    env = Env(dut, seed=905)
    await env.start()
    await start_traffic(env, [4, 6])
    config = QpConfig(qpn=5, pmtu=1, ring_log_size=5, dest_qpn=0x5A5A5, dst_mac=0x02_10_00_00_00_55,
                      psn=0xFFFFF0, wqe_idx=0xFFF8)
    await write_with_doorbell(env, 5, config)
    await env.mark_setup_done()
    await env.wait_done(budget=200000)
    await check_send_state(env, 5)
    await env.finish("qp_write_first_cycle")


@cocotb.test()
async def test_qp_reset_first_cycle(dut):
    """MODIFY to RESET on a QP in mid-traffic, a context WRITE, and a doorbell in the first cycle
    after the WRITE completes, while other QPs keep sending."""
    env = Env(dut, seed=904)
    await env.start()
    await start_traffic(env, [4, 5, 6])

    # reset QP 5 with its work outstanding
    env.peer.hold()
    await ClockCycles(dut.clk, 200)
    await env.qp_command(5, L.QP_CMD_MODIFY, L.QPS_RESET)
    await ClockCycles(dut.clk, 300)
    forget_qp(env, 5)
    env.peer.release()
    await env.wait_done(budget=200000)

    # bring QP 5 up again and use it
    config = QpConfig(qpn=5, pmtu=1, ring_log_size=5, dest_qpn=0x5A5A5, dst_mac=0x02_10_00_00_00_55,
                      psn=0xFFFFF0, wqe_idx=0x1234)
    await write_with_doorbell(env, 5, config)
    await env.mark_setup_done()
    await env.wait_done(budget=200000)
    await check_send_state(env, 5)
    await env.finish("qp_reset_first_cycle")
