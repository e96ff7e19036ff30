# =============================================================================
# test_reset.py : port behaviour in and after reset, reset under traffic
# =============================================================================

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, Timer

from tb import layouts as L
from tb.env import CLOCK_PS, Env
from tb.layouts import Record
from tb.mac import to_int

ACCEPT_SIGNALS = ("s_apb_pready", "s_axis_rec_tready", "m_axi_rready", "m_axi_bready")
OFFER_SIGNALS = ("m_axis_tx_tvalid", "m_axi_arvalid", "m_axi_awvalid", "m_axi_wvalid")
SYNC_STAGES = 2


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
