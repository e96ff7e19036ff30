# =============================================================================
# test_regs.py : register map, interrupts, counters and error log
# =============================================================================

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, Timer

from tb import layouts as L
from tb.env import CLOCK_PS, Env
from tb.layouts import Cqe, Record
from tb.model import psn_add
from tb.system import ERROR_STATUS, apb_idle, apb_pin_access, high, remote_error, silence_peer, wait_requests

# -----------------------------------------------------------------------------
# Register map
# -----------------------------------------------------------------------------

COUNTERS = list(range(L.REG_CNT_FRAMES, L.REG_CNT_BYTES_HI + 4, 4))
ERROR_LOG = [L.err_qp_register(s) for s in range(L.ERR_FIRST, L.ERR_LAST + 1)] + [
    L.err_psn_register(s) for s in range(L.ERR_FIRST, L.ERR_LAST + 1)
]
QP_DATA = [L.REG_QP_DATA + 4 * word for word in range(16)]

# address: (reset value, writable mask)
GLOBAL_REGISTERS = {
    L.REG_ID:              (L.ID_VALUE, 0),
    L.REG_VERSION:         (L.VERSION_VALUE, 0),
    L.REG_CTRL:            (0, 0x00000001),
    L.REG_STATUS:          (0, 0),
    L.REG_SRC_MAC_LO:      (0, 0xFFFFFFFF),
    L.REG_SRC_MAC_HI:      (0, 0x0000FFFF),
    L.REG_IP_TTL:          (0x40, 0x000000FF),
    L.REG_TICK_PRESCALE:   (589, 0x0000FFFF),
    L.REG_CREDIT_FREE:     (L.PSN_CREDITS, 0),
    L.REG_RSP_FREE:        (L.RSP_QUEUE, 0),
    L.REG_INT_STATUS:      (0, 0),
    L.REG_INT_ENABLE:      (0, L.INT_ALL),
    L.REG_ACKREQ_INTERVAL: (0, 0x0000000F),
    L.REG_QP_CMD_STATUS:   (0, 0),
}
GLOBAL_REGISTERS.update({address: (0, 0xFFFFFFFF) for address in QP_DATA})
GLOBAL_REGISTERS.update({address: (0, 0) for address in COUNTERS + ERROR_LOG})

CQ_REGISTERS = {
    L.CQ_BASE_LO:  (0, 0xFFFFFFFF),
    L.CQ_BASE_HI:  (0, 0xFFFFFFFF),
    L.CQ_LOG_SIZE: (4, 0x1F),
    L.CQ_CI:       (0, 0xFFFF),
    L.CQ_PI:       (0x10000, 0),
}

# write-only registers, which are not read back
WRITE_ONLY = (L.REG_DOORBELL, L.REG_QP_CMD)


def named_addresses():
    names = set(GLOBAL_REGISTERS) | set(WRITE_ONLY)
    for cqn in range(L.NUM_CQ):
        names.update(L.cq_register(cqn, offset) for offset in CQ_REGISTERS)
    return names


def reset_table():
    table = [(address, value) for address, (value, _) in GLOBAL_REGISTERS.items()]
    for cqn in range(L.NUM_CQ):
        table += [(L.cq_register(cqn, offset), value) for offset, (value, _) in CQ_REGISTERS.items()]
    return table


async def expect(env, address, wanted, what):
    seen = await env.read(address)
    if seen != wanted:
        env.checker.fault(f"{what}: 0x{address:04x} reads 0x{seen:08x}, expected 0x{wanted:08x}")
    return seen


# -----------------------------------------------------------------------------
# Reset values and access rules
# -----------------------------------------------------------------------------


@cocotb.test()
async def test_reset_values(dut):
    """Every named register, the 32 CQs included, reads its reset value."""
    env = Env(dut, seed=1501)
    await env.start(configure=False)
    for address, value in reset_table():
        await expect(env, address, value, "reset value")
    await env.finish("reset_values", dissect_capture=False)


@cocotb.test()
async def test_read_write(dut):
    """RW registers hold what was written within their fields, read-only ones ignore writes."""
    env = Env(dut, seed=1502)
    await env.start(configure=False)
    patterns = (0xFFFFFFFF, 0xA5A5A5A5, 0x5A5A5A5A, 0x00000000)

    # global RW registers
    for address, (_, mask) in GLOBAL_REGISTERS.items():
        if not mask or address == L.REG_ACKREQ_INTERVAL:
            continue
        for pattern in patterns:
            await env.write(address, pattern)
            await expect(env, address, pattern & mask, f"wrote 0x{pattern:08x}")
    for value in range(16):
        await env.write(L.REG_ACKREQ_INTERVAL, value | 0xABCDE0)
        await expect(env, L.REG_ACKREQ_INTERVAL, min(value, L.ACKREQ_LOG2_MAX), f"ACKREQ_INTERVAL wrote {value}")

    # every CQ, with LOG_SIZE clearing CI and PI
    for cqn in range(L.NUM_CQ):
        low = 0xFFFFFFE0 ^ (cqn << 5)
        high_word = 0x80000000 | cqn * 0x01010101
        log_size = 4 + cqn % 12
        await env.write(L.cq_register(cqn, L.CQ_BASE_LO), low)
        await env.write(L.cq_register(cqn, L.CQ_BASE_HI), high_word)
        await env.write(L.cq_register(cqn, L.CQ_CI), 0xFFFF0000 | (0x1234 + cqn))
        await expect(env, L.cq_register(cqn, L.CQ_CI), 0x1234 + cqn, f"CQ {cqn} CI")
        await env.write(L.cq_register(cqn, L.CQ_LOG_SIZE), 0xFFFFFFE0 | log_size)
        for offset, wanted in ((L.CQ_BASE_LO, low), (L.CQ_BASE_HI, high_word), (L.CQ_LOG_SIZE, log_size),
                               (L.CQ_CI, 0), (L.CQ_PI, 0x10000)):
            await expect(env, L.cq_register(cqn, offset), wanted, f"CQ {cqn} +0x{offset:02x}")
    for cqn in (0, 31):
        for value in range(4, 16):
            await env.write(L.cq_register(cqn, L.CQ_LOG_SIZE), value)
            await expect(env, L.cq_register(cqn, L.CQ_LOG_SIZE), value, f"CQ {cqn} LOG_SIZE")

    # read-only registers and fields
    for address, (value, mask) in GLOBAL_REGISTERS.items():
        if mask:
            continue
        before = await env.read(address)
        for pattern in (0xFFFFFFFF, 0):
            await env.write(address, pattern)
        await expect(env, address, before, "read-only after writes")
    for cqn in range(L.NUM_CQ):
        await env.write(L.cq_register(cqn, L.CQ_PI), 0xFFFFFFFF)
        await expect(env, L.cq_register(cqn, L.CQ_PI), 0x10000, f"CQ {cqn} PI after a write")

    # writes of one to an empty error log change nothing
    for address in ERROR_LOG:
        await env.write(address, 0xFFFFFFFF)
        await expect(env, address, 0, "error log after a write of ones")
    await env.finish("read_write", dissect_capture=False)


@cocotb.test()
async def test_address_map(dut):
    """Unnamed addresses below 0x1400 read zero and ignore writes, addresses from 0x1400 up complete
    with PSLVERR and have no effect."""
    env = Env(dut, seed=1503)
    await env.start(configure=False)
    named = named_addresses()

    # reserved addresses, with a probe of a live register after each write
    reserved = [address for address in range(0, L.REG_LIMIT, 4) if address not in named]
    await env.write(L.REG_SRC_MAC_LO, 0x13579BDF)
    for address in reserved:
        await env.write(address, 0xFFFFFFFF)
        seen = await env.read(address)
        if seen:
            env.checker.fault(f"reserved 0x{address:04x} reads 0x{seen:08x} after a write")
    await expect(env, L.REG_SRC_MAC_LO, 0x13579BDF, "after the reserved writes")
    env.log.info("%d reserved addresses below 0x%04x read zero after writes", len(reserved), L.REG_LIMIT)

    # error range: no alias onto the map
    await env.write(L.REG_INT_ENABLE, 0)
    sample = [0x1400, 0x1404, 0x1408, 0x1428, 0x17FC, 0x1800, 0x2008, 0x4000, 0x8028, 0xC02C, 0xFFFC]
    sample += [0x1400 + L.REG_CTRL, 0x1400 + L.REG_QP_CMD, 0x1400 + L.REG_DOORBELL, 0x2000 + L.REG_INT_ENABLE]
    for address in sample:
        await env.write(address, 0xFFFFFFFF, expect_error=True)
        await env.read(address, expect_error=True)
    for address, wanted in ((L.REG_CTRL, 0), (L.REG_INT_ENABLE, 0), (L.REG_QP_CMD_STATUS, 0),
                            (L.REG_SRC_MAC_LO, 0x13579BDF), (L.cq_register(0, L.CQ_LOG_SIZE), 4),
                            (L.cq_register(0, L.CQ_BASE_LO), 0), (L.REG_IP_TTL, 0x40)):
        await expect(env, address, wanted, "after writes at 0x1400 and above")
    if env.host.wqe_reads:
        env.checker.fault("a write in the error range started a WQE fetch")
    await env.finish("address_map", dissect_capture=False)


async def pin_reset(dut, settle):
    """Reset, then wait for the two synchronizer edges and settle more cycles, checking PREADY."""
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 6)
    dut.rst_n.value = 1
    faults = []
    for edge in range(2 + settle):
        await RisingEdge(dut.clk)
        if edge < 3 and high(dut.s_apb_pready):
            faults.append(f"PREADY high at edge {edge + 1} after the release")
    return faults


@cocotb.test()
async def test_first_access_after_reset(dut):
    """An APB write and an APB read whose setup phase is in the first cycle after the synchronized
    reset release (two edges after rst_n rises). The same one cycle later is reported alongside."""
    dut.rst_n.value = 0
    dut.clk.value = 0
    apb_idle(dut)
    dut.s_axis_rec_tvalid.value = 0
    dut.m_axis_tx_tready.value = 0
    for name in ("m_axi_arready", "m_axi_awready", "m_axi_wready", "m_axi_rvalid", "m_axi_bvalid"):
        getattr(dut, name).value = 0
    await Timer(CLOCK_PS, "ps")
    Clock(dut.clk, CLOCK_PS, unit="ps").start(start_high=False)
    faults = []
    for settle in (0, 1):
        when = "in the first cycle" if settle == 0 else "in the second cycle"
        faults += await pin_reset(dut, settle)
        cycles, _, error = await apb_pin_access(dut, L.REG_IP_TTL, 0x5C)
        await RisingEdge(dut.clk)
        _, value, _ = await apb_pin_access(dut, L.REG_IP_TTL)
        dut._log.info("write %s after reset: %s access-phase cycles, IP_TTL then reads 0x%02x", when, cycles, value)
        if settle == 0 and (cycles is None or error or value != 0x5C):
            faults.append(f"write {when} after reset: PREADY after {cycles} cycles, PSLVERR {int(error)}, "
                          f"IP_TTL then reads 0x{value:x}, expected 0x5c")

        faults += await pin_reset(dut, settle)
        cycles, value, error = await apb_pin_access(dut, L.REG_IP_TTL)
        dut._log.info("read %s after reset: %s access-phase cycles, IP_TTL 0x%02x", when, cycles, value)
        if settle == 0 and (cycles is None or error or value != 0x40):
            faults.append(f"read {when} after reset: PREADY after {cycles} cycles, PSLVERR {int(error)}, "
                          f"IP_TTL 0x{value:x}, expected the reset value 0x40")
    for fault in faults:
        dut._log.error(fault)
    assert not faults, f"{len(faults)} faults, first: {faults[0]}"


@cocotb.test()
async def test_qp_command_rules(dut):
    """A QP_CMD write while a command is busy, or with an unknown code, gets PSLVERR and is ignored."""
    env = Env(dut, seed=1508)
    await env.start()
    config = await env.add_qp(12, pmtu=2, psn=0xABCDE, wqe_idx=0x77)
    await env.add_qp(13, pmtu=3, psn=0x13579, wqe_idx=0x10)
    image = config.image()
    for word in range(16):
        await env.write(L.REG_QP_DATA + 4 * word, (image >> (32 * word)) & 0xFFFFFFFF)

    # a WRITE of QP 12, then a READ of QP 13 while it is still busy
    await env.write(L.REG_QP_CMD, 12 | (L.QP_CMD_WRITE << 16))
    busy = await env.read(L.REG_STATUS)
    refused = await env.write(L.REG_QP_CMD, 13 | (L.QP_CMD_READ << 16), expect_error=bool(busy & L.STATUS_QP_CMD_BUSY))
    env.log.info("STATUS 0x%x right after the WRITE, second command PSLVERR %d", busy, int(refused))
    if not busy & L.STATUS_QP_CMD_BUSY:
        env.checker.fault("STATUS.QP_CMD_BUSY clear two accesses after a context WRITE was started")
    for _ in range(200):
        if not (await env.read(L.REG_QP_CMD_STATUS)) & 1:
            break
    word = 0
    for index in range(16):
        word |= (await env.read(L.REG_QP_DATA + 4 * index)) << (32 * index)
    if word != image:
        env.checker.fault("QP_DATA changed, so the refused READ of QP 13 ran")

    # unknown codes
    for code in (0, 4, 15):
        await env.write(L.REG_QP_CMD, 13 | (code << 16), expect_error=True)
        await expect(env, L.REG_QP_CMD_STATUS, 0, f"QP_CMD_STATUS after command code {code}")
    word = await env.read_qp(12)
    for name in ("psn", "wqe_idx", "pmtu", "dest_qpn"):
        if L.qpc_field(word, name) != L.qpc_field(image, name):
            env.checker.fault(f"QP 12 {name} reads 0x{L.qpc_field(word, name):x} after the WRITE")
    await env.finish("qp_command_rules", dissect_capture=False)


# -----------------------------------------------------------------------------
# Interrupts
# -----------------------------------------------------------------------------


async def check_cause(env, bit, name, keep=0):
    """The cause has set its bit: irq follows INT_ENABLE, and a write of one clears the bit. The
    bits of keep hold causes still to be checked and are never written."""
    dut = env.dut
    status = await env.read(L.REG_INT_STATUS)
    if not status & bit:
        env.checker.fault(f"{name}: INT_STATUS 0x{status:02x} does not show the cause")
        return
    for enable in (0, L.INT_ALL & ~bit, bit, L.INT_ALL):
        await env.write(L.REG_INT_ENABLE, enable)
        await ClockCycles(dut.clk, 1)
        status = await env.read(L.REG_INT_STATUS)
        wanted = bool(status & enable)
        if high(dut.irq) != wanted:
            env.checker.fault(f"{name}: irq {int(high(dut.irq))} with INT_STATUS 0x{status:02x} "
                              f"and INT_ENABLE 0x{enable:02x}")
    await env.write(L.REG_INT_STATUS, L.INT_ALL & ~bit & ~keep)
    status = await env.read(L.REG_INT_STATUS)
    if not status & bit:
        env.checker.fault(f"{name}: cleared by a write of one to the other bits")
    if status & keep != keep:
        env.checker.fault(f"{name}: INT_STATUS 0x{status:02x} lost a cause of 0x{keep:02x}")
    await env.write(L.REG_INT_STATUS, bit)
    await ClockCycles(dut.clk, 1)
    status = await env.read(L.REG_INT_STATUS)
    if status & bit:
        env.checker.fault(f"{name}: still set after a write of one to it")
    if high(dut.irq) != bool(status & L.INT_ALL):
        env.checker.fault(f"{name}: irq {int(high(dut.irq))} with INT_STATUS 0x{status:02x}, all enabled")
    await env.write(L.REG_INT_ENABLE, 0)


async def clear_all(env):
    await env.write(L.REG_INT_ENABLE, 0)
    await env.write(L.REG_INT_STATUS, L.INT_ALL)


@cocotb.test()
async def test_interrupts(dut):
    """CQ_STALL, REC_DROP, ACK_DROP, NAK and CMD_DONE, each raised from the ports, masked and cleared."""
    env = Env(dut, seed=1504)
    await env.start()
    await env.add_qp(1, pmtu=1)
    await env.add_qp(2, pmtu=1)
    await env.add_cq(3, 4)
    await env.add_qp(3, pmtu=1, cqn=3, ring_log_size=6)
    await clear_all(env)

    # CMD_DONE
    await env.qp_command(1, L.QP_CMD_READ)
    await check_cause(env, L.INT_CMD_DONE, "CMD_DONE")
    await env.mark_setup_done()

    # REC_DROP
    await env.accepted(env.records.send(Record(9, qpn=1)))
    await ClockCycles(dut.clk, 10)
    await check_cause(env, L.INT_REC_DROP, "REC_DROP")

    # ACK_DROP: an ACK with nothing outstanding lies outside the window
    await env.accepted(env.records.send(Record(L.REC_ACK, qpn=1, psn=env.qps[1].config.psn, syndrome=L.SYN_ACK)))
    await ClockCycles(dut.clk, 20)
    await check_cause(env, L.INT_ACK_DROP, "ACK_DROP")

    # NAK: the peer answers the third packet of a Send with a sequence error NAK
    env.peer.faults.nak[(2, psn_add(env.qps[2].config.psn, 3))] = L.SYN_NAK_SEQ
    await env.post(2, env.send_wqe(1000, pieces=2))
    await env.wait_done(budget=40000)
    await check_cause(env, L.INT_NAK, "NAK")

    # CQ_STALL: a 16-entry CQ whose CI the test holds back
    cq = env.cqs[3]
    cq.manual_ci = True
    for _ in range(20):
        await env.post(3, env.send_wqe(0), ring=False)
    await env.doorbell(3)
    for _ in range(200):
        if (await env.read(L.REG_STATUS)) & L.STATUS_CQ_STALL:
            break
        await ClockCycles(dut.clk, 20)
    else:
        env.checker.fault("STATUS.CQ_STALL never set with the CQ full")
    status = await env.read(L.REG_INT_STATUS)
    if not status & L.INT_CQ_STALL:
        env.checker.fault(f"INT_STATUS 0x{status:02x} does not show CQ_STALL while the CQ is full")
    await env.write(L.REG_INT_STATUS, L.INT_CQ_STALL)
    if not (await env.read(L.REG_INT_STATUS)) & L.INT_CQ_STALL:
        env.checker.fault("CQ_STALL cleared while the completion writer still waits")
    await env.write(L.REG_INT_ENABLE, L.INT_CQ_STALL)
    await ClockCycles(dut.clk, 1)
    if not high(dut.irq):
        env.checker.fault("irq low with CQ_STALL set and enabled")
    cq.manual_ci = False
    await env.wait_done(budget=40000)
    if (await env.read(L.REG_STATUS)) & L.STATUS_CQ_STALL:
        env.checker.fault("STATUS.CQ_STALL still set after CI was written")
    await check_cause(env, L.INT_CQ_STALL, "CQ_STALL")

    await clear_all(env)
    if high(dut.irq) or await env.read(L.REG_INT_STATUS):
        env.checker.fault("INT_STATUS or irq not clear at the end")
    await env.finish("interrupts")


# -----------------------------------------------------------------------------
# Counters
# -----------------------------------------------------------------------------


async def counter_values(env):
    return {address: await env.read(address) for address in COUNTERS}


@cocotb.test()
async def test_counters(dut):
    """Each counter against the events the test caused."""
    env = Env(dut, seed=1505)
    await env.start()
    for qpn in (4, 5, 6):
        await env.add_qp(qpn, pmtu=1, ring_log_size=6)
    await env.mark_setup_done()

    # no QP context access while idle
    before = await env.read(L.REG_CNT_QPC_ACCESS)
    await ClockCycles(dut.clk, 1000)
    after = await env.read(L.REG_CNT_QPC_ACCESS)
    if after != before:
        env.checker.fault(f"CNT_QPC_ACCESS moved from {before} to {after} with every QP idle")
    for command in (L.QP_CMD_READ, L.QP_CMD_WRITE):
        before = await env.read(L.REG_CNT_QPC_ACCESS)
        if command == L.QP_CMD_READ:
            await env.qp_command(4, command)
        else:
            await env.write_qp(env.qps[4].config)
        after = await env.read(L.REG_CNT_QPC_ACCESS)
        env.log.info("QP command %d made %d QP context accesses", command, after - before)
        if after == before:
            env.checker.fault(f"QP command {command} made no QP context access")
    await env.mark_setup_done()

    # traffic with sequence error NAKs on two QPs
    start = await counter_values(env)
    start_frames = len(env.captured)
    env.peer.faults.drop_requests.add((4, psn_add(env.qps[4].config.psn, 3)))
    env.peer.faults.drop_requests.add((5, psn_add(env.qps[5].config.psn, 1)))
    for index in range(6):
        for qpn in (4, 5, 6):
            await env.post(qpn, env.write_wqe(env.rng.randrange(0, 1500), pieces=2), ring=index == 5)
    await env.wait_done(budget=80000)

    # dropped records
    for rtype in (0, 5, 0x7F, 0xFF):
        await env.accepted(env.records.send(Record(rtype, qpn=4)))
    for qpn in (4, 5, 6, 6):
        await env.accepted(env.records.send(Record(L.REC_ACK, qpn=qpn, psn=psn_add(env.qps[qpn].wire_psn, 9),
                                                   syndrome=L.SYN_ACK)))
    await ClockCycles(dut.clk, 50)
    traffic_accesses = (await env.read(L.REG_CNT_QPC_ACCESS) - start[L.REG_CNT_QPC_ACCESS]) & 0xFFFFFFFF
    traffic_frames = len(env.captured) - env.baseline["captured"]

    # ACK for a QP moved out of RTS with a message still outstanding
    env.peer.hold()
    await env.post(6, env.send_wqe(50))
    await wait_requests(env, 6, env.model.qps[6].sent_packets + 1)
    psn = psn_add(env.qps[6].wire_psn, -1)
    await env.qp_command(6, L.QP_CMD_MODIFY, L.QPS_RTR)
    await env.accepted(env.records.send(Record(L.REC_ACK, qpn=6, psn=psn, syndrome=L.SYN_ACK)))
    await ClockCycles(dut.clk, 50)
    await env.qp_command(6, L.QP_CMD_MODIFY, L.QPS_RTS)
    env.peer.release()
    await env.wait_done(budget=40000)
    await env.mark_setup_done()

    # against the events
    end = await counter_values(env)
    delta = {address: (end[address] - start[address]) & 0xFFFFFFFF for address in COUNTERS}
    restarts = [count for qpn in (4, 5) for _, count in env.model.qps[qpn].restarts]
    frames = len(env.captured) - start_frames
    wanted = {
        L.REG_CNT_FRAMES: frames,
        L.REG_CNT_REC_DROP: 4,
        L.REG_CNT_ACK_DROP_WINDOW: 4,
        L.REG_CNT_ACK_DROP_STATE: 1,
        L.REG_CNT_CMPL: sum(state.completed for state in env.qps.values()),
        L.REG_CNT_RETX: sum(restarts),
        L.REG_CNT_TIMEOUT: 0,
        L.REG_CNT_RNR_WAIT: 0,
        L.REG_CNT_NAK_SEQ: 2,
        L.REG_CNT_NAK_RNR: 0,
        L.REG_CNT_NAK_REMOTE_ACCESS: 0,
        L.REG_CNT_NAK_INVALID_REQ: 0,
        L.REG_CNT_NAK_REMOTE_OP: 0,
    }
    for address, value in wanted.items():
        if delta[address] != value:
            env.checker.fault(f"counter 0x{address:04x} moved by {delta[address]}, expected {value}")
    if traffic_accesses > 2 * traffic_frames + 2 * len(restarts) or not traffic_accesses:
        env.checker.fault(f"CNT_QPC_ACCESS moved by {traffic_accesses} for {traffic_frames} packets "
                          f"and {len(restarts)} rewinds")
    env.log.info("counters moved by %s", {f"0x{a:04x}": v for a, v in delta.items()})

    # CNT_BYTES: a read of LO captures HI, and HI returns the capture whatever happens after it
    captured = sum(len(frame) for frame in env.captured)
    low = await env.read(L.REG_CNT_BYTES_LO)
    if low != captured:
        env.checker.fault(f"CNT_BYTES_LO reads {low}, {captured} frame bytes were captured")
    await env.post(4, env.send_wqe(300))
    await env.wait_done(budget=20000)
    if await env.read(L.REG_CNT_BYTES_HI) != 0:
        env.checker.fault("CNT_BYTES_HI is not the value captured by the last LO read")
    low_after = await env.read(L.REG_CNT_BYTES_LO)
    if low_after - low != sum(len(frame) for frame in env.captured) - captured:
        env.checker.fault(f"CNT_BYTES_LO moved by {low_after - low} over one more message")
    await env.finish("counters")


# -----------------------------------------------------------------------------
# Error log and the recovery interrupts
# -----------------------------------------------------------------------------


@cocotb.test()
async def test_error_log(dut):
    """Remote access, invalid request and operational error NAKs, a second remote access error for
    OVERRUN, and a payload read error: log entries, QP_ERROR, counters and flush completions."""
    env = Env(dut, seed=1506)
    await env.start()
    cases = {20: L.SYN_NAK_ACCESS, 21: L.SYN_NAK_INVALID, 22: L.SYN_NAK_OP, 23: L.SYN_NAK_ACCESS}
    for qpn in list(cases) + [24]:
        await env.add_qp(qpn, pmtu=1, ring_log_size=6)
    await env.mark_setup_done()
    await clear_all(env)

    logged = {}
    for qpn, syndrome in cases.items():
        logged[ERROR_STATUS[syndrome]] = (qpn, await remote_error(env, qpn, syndrome))
        await ClockCycles(dut.clk, 200)
        if ERROR_STATUS[syndrome] == L.CST_REMOTE_ACCESS and qpn == 20:
            await expect(env, L.err_qp_register(L.CST_REMOTE_ACCESS), 0x80000000 | qpn, "first access error")

    # payload read error on the second of three WQEs
    await env.post(24, env.send_wqe(100))
    await env.wait_done(budget=20000)
    bad = env.send_wqe(200)
    env.host.error_ranges.append((bad.sges[0].addr, bad.sges[0].addr + 200))
    cause = await env.post(24, bad, ring=False)
    after = await env.post(24, env.send_wqe(30), ring=False)
    env.model.expected_completions[24].extend([
        Cqe(cause, 24, L.WQE_SEND, L.CST_LOCAL_ACCESS), Cqe(after, 24, L.WQE_SEND, L.CST_FLUSHED)])
    env.model.qps[24].posted.clear()
    env.recovery_events += 1
    await env.doorbell(24)
    logged[L.CST_LOCAL_ACCESS] = (24, psn_add(env.qps[24].config.psn, 1))
    await env.wait_done(budget=60000)

    # a WQE posted to a QP in error is flushed without being sent
    frames = len(env.captured)
    await env.post(21, env.send_wqe(10), ring=False)
    env.model.qps[21].posted.clear()
    await env.doorbell(21)
    await env.wait_done(budget=20000)
    if len(env.captured) != frames:
        env.checker.fault("a WQE posted to a QP in error was sent")

    # log entries
    for status in range(L.ERR_FIRST, L.ERR_LAST + 1):
        if status in logged:
            qpn, psn = logged[status]
            overrun = 0x40000000 if status == L.CST_REMOTE_ACCESS else 0
            await expect(env, L.err_qp_register(status), 0x80000000 | overrun | qpn, f"ERR{status}_QP")
            await expect(env, L.err_psn_register(status), psn, f"ERR{status}_PSN")
        else:
            await expect(env, L.err_qp_register(status), 0, f"ERR{status}_QP")
    await env.write(L.err_qp_register(L.CST_REMOTE_ACCESS), 0x40000000)
    await expect(env, L.err_qp_register(L.CST_REMOTE_ACCESS), 0x80000000 | 23, "ERR2_QP after clearing OVERRUN")
    await env.write(L.err_qp_register(L.CST_REMOTE_ACCESS), 0x80000000)
    seen = await env.read(L.err_qp_register(L.CST_REMOTE_ACCESS))
    if seen >> 30:
        env.checker.fault(f"ERR2_QP reads 0x{seen:08x} after VALID was cleared")
    await check_cause(env, L.INT_QP_ERROR, "QP_ERROR", keep=L.INT_NAK)

    # counters and credits
    for address, value in ((L.REG_CNT_NAK_REMOTE_ACCESS, 2), (L.REG_CNT_NAK_INVALID_REQ, 1),
                           (L.REG_CNT_NAK_REMOTE_OP, 1)):
        await expect(env, address, value, "NAK counter")
    await check_cause(env, L.INT_NAK, "NAK")
    await env.finish("error_log")


@cocotb.test()
async def test_timeout_and_rnr(dut):
    """A lost last packet ends in a local ACK timeout and a resend, an RNR NAK in a wait and a resend,
    and a QP whose peer never answers ends in RETRY_EXCEEDED."""
    env = Env(dut, seed=1507)
    await env.start()
    await env.add_qp(30, pmtu=1, timeout=1)
    await env.add_qp(31, pmtu=1)
    await env.add_qp(32, pmtu=1, timeout=1, retry_cnt=1)
    await env.mark_setup_done()
    await clear_all(env)

    def rewinds(pending):
        record = pending.record
        if record.rtype == L.REC_ACK and record.syndrome >> 5 == 1 and record.qpn in env.qps:
            if env.model.note_nak(record.qpn, record.psn):
                env.recovery_events += 1

    env.records.listeners.append(rewinds)

    # local ACK timeout: the only packet lost, so no NAK can follow
    lost = env.qps[30].config.psn
    env.peer.faults.drop_requests.add((30, lost))
    await env.post(30, env.send_wqe(60))
    await wait_requests(env, 30, 1)
    sent = env.cycle()
    env.model.note_nak(30, lost)
    env.recovery_events += 1

    # RNR NAK with timer code 1 (0.01 ms)
    rnr_psn = env.qps[31].config.psn
    env.peer.faults.nak[(31, rnr_psn)] = L.SYN_RNR | 1
    await env.post(31, env.send_wqe(60))
    await env.wait_done(budget=200000)
    resent = [entry[0] for entry in env.frame_log if entry[2] == 30]
    if len(resent) == 2:
        env.log.info("timeout resend %d cycles after the first send", resent[1] - sent)
    rnr = [entry[0] for entry in env.frame_log if entry[2] == 31]
    if len(rnr) == 2:
        delay = (rnr[1] - rnr[0]) * CLOCK_PS * 1e-6
        env.log.info("RNR resend %.2f us after the first send", delay)
        if delay < 10.0:
            env.checker.fault(f"RNR resend after {delay:.2f} us, the RNR delay of code 1 is 10 us")
    await expect(env, L.REG_CNT_TIMEOUT, 1, "CNT_TIMEOUT")
    await expect(env, L.REG_CNT_NAK_RNR, 1, "CNT_NAK_RNR")
    await expect(env, L.REG_CNT_RNR_WAIT, 1, "CNT_RNR_WAIT")
    await check_cause(env, L.INT_TIMEOUT, "TIMEOUT")

    # retry exhaustion on a QP whose peer is silent
    silence_peer(env, 32)
    await env.post(32, env.send_wqe(20))
    await wait_requests(env, 32, 1)
    env.model.note_nak(32, env.qps[32].config.psn)
    env.recovery_events += 1
    await env.wait_done(budget=200000)
    await expect(env, L.err_qp_register(L.CST_RETRY_EXCEEDED), 0x80000000 | 32, "ERR5_QP")
    await expect(env, L.err_psn_register(L.CST_RETRY_EXCEEDED), env.qps[32].config.psn, "ERR5_PSN")
    await check_cause(env, L.INT_QP_ERROR, "QP_ERROR")
    await env.finish("timeout_and_rnr")
