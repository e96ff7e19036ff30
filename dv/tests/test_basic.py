# =============================================================================
# test_basic.py : registers, opcodes, MTUs, WQE forms and PSN rules
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

from tb import layouts as L
from tb.env import Env
from tb.layouts import Wqe

# -----------------------------------------------------------------------------
# Registers
# -----------------------------------------------------------------------------

COUNTERS = [
    L.REG_CNT_FRAMES,
    L.REG_CNT_QPC_ACCESS,
    L.REG_CNT_REC_DROP,
    L.REG_CNT_ACK_DROP_WINDOW,
    L.REG_CNT_ACK_DROP_STATE,
    L.REG_CNT_CMPL,
    L.REG_CNT_RETX,
    L.REG_CNT_TIMEOUT,
    L.REG_CNT_RNR_WAIT,
    L.REG_CNT_NAK_SEQ,
    L.REG_CNT_NAK_RNR,
    L.REG_CNT_NAK_REMOTE_ACCESS,
    L.REG_CNT_NAK_INVALID_REQ,
    L.REG_CNT_NAK_REMOTE_OP,
    L.REG_CNT_BYTES_LO,
    L.REG_CNT_BYTES_HI,
]

ERROR_LOG = [L.err_qp_register(s) for s in range(L.ERR_FIRST, L.ERR_LAST + 1)] + [
    L.err_psn_register(s) for s in range(L.ERR_FIRST, L.ERR_LAST + 1)
]

RESET_VALUES = [
    (L.REG_ID,              L.ID_VALUE),
    (L.REG_VERSION,         L.VERSION_VALUE),
    (L.REG_CTRL,            0),
    (L.REG_STATUS,          0),
    (L.REG_SRC_MAC_LO,      0),
    (L.REG_SRC_MAC_HI,      0),
    (L.REG_IP_TTL,          0x40),
    (L.REG_TICK_PRESCALE,   589),
    (L.REG_CREDIT_FREE,     4096),
    (L.REG_RSP_FREE,        64),
    (L.REG_INT_STATUS,      0),
    (L.REG_INT_ENABLE,      0),
    (L.REG_ACKREQ_INTERVAL, 0),
    (L.REG_QP_CMD_STATUS,   0),
] + [(address, 0) for address in COUNTERS + ERROR_LOG]

READ_WRITE = [
    (L.REG_CTRL,          0x00000001),
    (L.REG_SRC_MAC_LO,    0xFFFFFFFF),
    (L.REG_SRC_MAC_HI,    0x0000FFFF),
    (L.REG_IP_TTL,        0x000000FF),
    (L.REG_TICK_PRESCALE, 0x0000FFFF),
    (L.REG_INT_ENABLE,    L.INT_ALL),
]

READ_ONLY = [
    L.REG_ID,
    L.REG_VERSION,
    L.REG_STATUS,
    L.REG_CREDIT_FREE,
    L.REG_RSP_FREE,
    L.REG_QP_CMD_STATUS,
] + COUNTERS + ERROR_LOG

UNNAMED = [0x0038, 0x003C, 0x0048, 0x007C, 0x00C0, 0x00C4, 0x00F8, 0x00FC, 0x0140, 0x0FFC, 0x1014, 0x13FC]

APB_ACCESS_CYCLES = 2


async def apb_timing(dut, counts):
    """Access-phase cycles of every APB access, sampled mid-cycle."""
    cycles = 0
    while True:
        await FallingEdge(dut.clk)
        if int(dut.s_apb_psel.value) and int(dut.s_apb_penable.value):
            cycles += 1
            if int(dut.s_apb_pready.value):
                counts[cycles] = counts.get(cycles, 0) + 1
                cycles = 0


@cocotb.test()
async def test_registers(dut):
    env = Env(dut, seed=101)
    await env.start(configure=False)
    timing = {}
    monitor = cocotb.start_soon(apb_timing(dut, timing))

    # reset values
    for address, value in RESET_VALUES:
        seen = await env.read(address)
        if seen != value:
            env.checker.fault(f"register 0x{address:04x} resets to 0x{seen:08x}, expected 0x{value:08x}")
    for cqn in (0, 17, 31):
        for offset, value in ((L.CQ_BASE_LO, 0), (L.CQ_BASE_HI, 0), (L.CQ_LOG_SIZE, 4), (L.CQ_CI, 0), (L.CQ_PI, 0x10000)):
            seen = await env.read(L.cq_register(cqn, offset))
            if seen != value:
                env.checker.fault(f"CQ {cqn} +0x{offset:x} resets to 0x{seen:x}, expected 0x{value:x}")

    # writable fields, with bits outside them reading zero
    for address, mask in READ_WRITE:
        for pattern in (0xFFFFFFFF, 0x5A5A5A5A, 0):
            await env.write(address, pattern)
            seen = await env.read(address)
            if seen != pattern & mask:
                env.checker.fault(f"register 0x{address:04x}: wrote 0x{pattern:08x}, read 0x{seen:08x}")
    for value in range(16):
        await env.write(L.REG_ACKREQ_INTERVAL, 0xFFFFFFF0 | value)
        seen = await env.read(L.REG_ACKREQ_INTERVAL)
        if seen != min(value, L.ACKREQ_LOG2_MAX):
            env.checker.fault(f"ACKREQ_INTERVAL: wrote {value}, read 0x{seen:x}")
    for word in range(16):
        value = env.rng.randrange(1 << 32)
        await env.write(L.REG_QP_DATA + 4 * word, value)
        if await env.read(L.REG_QP_DATA + 4 * word) != value:
            env.checker.fault(f"QP_DATA{word} does not hold 0x{value:08x}")
    base = 0x12_3456_7800 + 0x40
    await env.write(L.cq_register(5, L.CQ_BASE_LO), base & 0xFFFFFFFF)
    await env.write(L.cq_register(5, L.CQ_BASE_HI), base >> 32)
    await env.write(L.cq_register(5, L.CQ_CI), 0x1234)
    await env.write(L.cq_register(5, L.CQ_LOG_SIZE), 7)
    seen = [await env.read(L.cq_register(5, offset)) for offset in (L.CQ_BASE_LO, L.CQ_BASE_HI, L.CQ_LOG_SIZE, L.CQ_CI, L.CQ_PI)]
    if seen != [base & 0xFFFFFFFF, base >> 32, 7, 0, 0x10000]:
        env.checker.fault(f"CQ 5 after LOG_SIZE write reads {[hex(v) for v in seen]}")

    # read-only registers, the W1C error log and CQ PI ignore writes
    for address in READ_ONLY + [L.cq_register(5, L.CQ_PI)]:
        before = await env.read(address)
        await env.write(address, 0xFFFFFFFF)
        await env.write(address, 0)
        seen = await env.read(address)
        if seen != before:
            env.checker.fault(f"read-only 0x{address:04x} read 0x{before:08x}, then 0x{seen:08x} after writes")

    # pstrb and paddr[1:0] are ignored: a byte write writes the whole register
    await env.write(L.REG_SRC_MAC_LO, 0xFFFFFFFF)
    await env._apb(env.apb.write(L.REG_SRC_MAC_LO + 1, b"\xab"), "byte write")
    seen = await env.read(L.REG_SRC_MAC_LO)
    if seen != 0x0000AB00:
        env.checker.fault(f"SRC_MAC_LO after a write of byte 1 reads 0x{seen:08x}, expected 0x0000ab00")
    for lane in range(1, 4):
        response = await env._apb(env.apb.read(L.REG_ID + lane, 1), "byte read")
        if response.data[0] != L.ID_VALUE >> (8 * lane) & 0xFF:
            env.checker.fault(f"byte {lane} of ID reads 0x{response.data[0]:02x}")

    # unnamed addresses and the error range
    for address in UNNAMED:
        await env.write(address, 0xFFFFFFFF)
        if await env.read(address) != 0:
            env.checker.fault(f"unnamed address 0x{address:04x} does not read zero")
    for address in (0x1400, 0x2000, 0xFFFC):
        await env.write(address, 1, expect_error=True)
        await env.read(address, expect_error=True)

    # a QP command with an unknown code is refused
    await env.write(L.REG_QP_CMD, 5 | (7 << 16), expect_error=True)
    if await env.read(L.REG_QP_CMD_STATUS) != 0:
        env.checker.fault("an unknown QP command left QP_CMD_STATUS busy")

    # a finished command sets CMD_DONE, and irq follows INT_STATUS and INT_ENABLE
    await env.write(L.REG_INT_ENABLE, 0)
    await env.write(L.REG_INT_STATUS, L.INT_ALL)
    await env.qp_command(3, L.QP_CMD_READ)
    status = await env.read(L.REG_INT_STATUS)
    if status & L.INT_CMD_DONE == 0:
        env.checker.fault(f"INT_STATUS 0x{status:02x} after a QP command does not show CMD_DONE")
    if int(dut.irq.value):
        env.checker.fault("irq is high with INT_ENABLE clear")
    await env.write(L.REG_INT_ENABLE, L.INT_CMD_DONE)
    await ClockCycles(dut.clk, 1)
    if not int(dut.irq.value):
        env.checker.fault("irq is low with CMD_DONE set and enabled")
    await env.write(L.REG_INT_STATUS, L.INT_CMD_DONE)
    await ClockCycles(dut.clk, 1)
    if int(dut.irq.value) or (await env.read(L.REG_INT_STATUS)) & L.INT_CMD_DONE:
        env.checker.fault("CMD_DONE or irq still set after writing one to CMD_DONE")

    monitor.cancel()
    if set(timing) != {APB_ACCESS_CYCLES}:
        env.checker.fault(f"APB accesses by access-phase cycles: {timing}, expected {APB_ACCESS_CYCLES} for all")
    await env.finish("registers", dissect_capture=False)


@cocotb.test()
async def test_qp_context(dut):
    env = Env(dut, seed=102)
    await env.start()
    config = await env.add_qp(9, pmtu=3, weight=5, cqn=3, tos=0xB8, max_rd=4, psn=0x123456, wqe_idx=0x20)
    word = await env.read_qp(9)
    image = config.image()
    for name in L.QPC_FIELDS:
        if name == "ip_csum_part":
            continue
        if L.qpc_field(word, name) != L.qpc_field(image, name):
            env.checker.fault(
                f"QP 9 {name} reads 0x{L.qpc_field(word, name):x}, written 0x{L.qpc_field(image, name):x}"
            )
    partial = sum([0x4500 | config.tos, 0x4000, 0x0011, config.src_ip >> 16, config.src_ip & 0xFFFF,
                   config.dst_ip >> 16, config.dst_ip & 0xFFFF])
    while partial >> 16:
        partial = (partial & 0xFFFF) + (partial >> 16)
    if L.qpc_field(word, "ip_csum_part") != partial:
        env.checker.fault(f"ip_csum_part 0x{L.qpc_field(word, 'ip_csum_part'):04x}, expected 0x{partial:04x}")
    await env.finish("qp_context", dissect_capture=False)


# -----------------------------------------------------------------------------
# Packets
# -----------------------------------------------------------------------------


@cocotb.test()
async def test_opcodes(dut):
    """Send, Write and Read in every position at MTU 256, with SE, a reserved opcode and zero lengths."""
    env = Env(dut, seed=103)
    await env.start()
    await env.add_qp(1, pmtu=1, ring_log_size=6)
    await env.mark_setup_done()

    wqes = [
        env.send_wqe(100),
        env.send_wqe(700, pieces=3),
        env.send_wqe(300, solicited=True),
        env.send_wqe(600, solicited=True, pieces=2),
        env.write_wqe(200),
        env.write_wqe(1000, pieces=4),
        env.read_wqe(100),
        env.read_wqe(1000),
        env.send_wqe(0),
        env.write_wqe(0),
        env.read_wqe(0),
        env.send_wqe(40, opcode=5),
    ]
    for wqe in wqes:
        await env.post(1, wqe)
    await env.wait_done(budget=60000)
    await env.finish("opcodes")


@cocotb.test()
async def test_every_mtu(dut):
    env = Env(dut, seed=104, mac="random")
    await env.start()
    for pmtu in range(1, 6):
        await env.add_qp(pmtu, pmtu=pmtu)
    await env.mark_setup_done()
    for pmtu in range(1, 6):
        mtu = L.MTU_BYTES[pmtu]
        for length in (mtu - 1, mtu, mtu + 1, 3 * mtu + 5):
            await env.post(pmtu, env.send_wqe(length, pieces=2), ring=False)
            await env.post(pmtu, env.write_wqe(length, pieces=3), ring=False)
        await env.post(pmtu, env.read_wqe(5 * mtu // 2), ring=False)
        await env.doorbell(pmtu)
    await env.wait_done(budget=200000)
    await env.finish("every_mtu")


@cocotb.test()
async def test_multi_slot(dut):
    """Inline payloads and SGE lists that fill one to four slots, and oversized slot counts."""
    env = Env(dut, seed=105)
    await env.start()
    await env.add_qp(2, pmtu=2, ring_log_size=7)
    await env.mark_setup_done()
    for length in (0, 1, 31, 32, 33, 95, 96, 97, 159, 160, 161, 223, 224):
        await env.post(2, env.send_wqe(length, inline=True, solicited=length % 2 == 1))
    for length in (1, 63, 224):
        await env.post(2, env.write_wqe(length, inline=True))
    for pieces in range(1, L.MAX_SGES + 1):
        await env.post(2, env.send_wqe(40 * pieces + 3, pieces=pieces))
        await env.post(2, env.write_wqe(700 + pieces, pieces=pieces))
    roomy = env.send_wqe(20)
    roomy.slot_count = 4
    await env.post(2, roomy)
    await env.wait_done(budget=150000)
    await env.finish("multi_slot")


@cocotb.test()
async def test_zero_length(dut):
    env = Env(dut, seed=106)
    await env.start()
    await env.add_qp(3, pmtu=5)
    await env.mark_setup_done()
    for wqe in (env.send_wqe(0), env.send_wqe(0, inline=True), env.write_wqe(0), env.read_wqe(0),
                env.send_wqe(0, solicited=True)):
        await env.post(3, wqe)
    zero_sges = Wqe(opcode=L.WQE_SEND, length=0, sges=[env.buffer(0), env.buffer(0)])
    await env.post(3, zero_sges)
    skipped = Wqe(opcode=L.WQE_SEND, length=30, sges=[env.buffer(0), env.buffer(30), env.buffer(0)])
    await env.post(3, skipped)
    await env.wait_done(budget=30000)
    await env.finish("zero_length")


@cocotb.test()
async def test_psn_wrap(dut):
    """Messages and Read requests whose PSNs cross 2^24."""
    env = Env(dut, seed=107)
    await env.start()
    await env.add_qp(4, pmtu=1, psn=(1 << 24) - 7)
    await env.add_qp(5, pmtu=1, psn=(1 << 24) - 2)
    await env.add_qp(6, pmtu=1, psn=(1 << 24) - 1)
    await env.mark_setup_done()
    await env.post(4, env.send_wqe(256 * 10 + 1, pieces=3))
    await env.post(5, env.read_wqe(256 * 6))
    await env.post(5, env.write_wqe(300))
    for _ in range(4):
        await env.post(6, env.send_wqe(8))
    await env.wait_done(budget=60000)
    await env.finish("psn_wrap")


@cocotb.test()
async def test_payload_lengths(dut):
    """Every payload length from 0 to 67, inline and from SGEs, so every PadCnt and tkeep occurs."""
    env = Env(dut, seed=108)
    await env.start()
    await env.add_qp(7, pmtu=1, ring_log_size=9)
    await env.mark_setup_done()
    for length in range(68):
        await env.post(7, env.send_wqe(length, inline=True), ring=False)
        await env.post(7, env.write_wqe(length, offset=length % 32), ring=False)
        if length % 8 == 7:
            await env.doorbell(7)
    await env.doorbell(7)
    await env.wait_done(budget=120000)
    await env.finish("payload_lengths")


@cocotb.test()
async def test_back_to_back_sends(dut):
    """One QP alone with many one-slot Sends: each WQE is sent exactly once, in order."""
    env = Env(dut, seed=109)
    await env.start()
    await env.add_qp(5, pmtu=5, ring_log_size=7)
    await env.mark_setup_done()
    for _ in range(96):
        await env.post(5, env.send_wqe(8, inline=True), ring=False)
    await env.doorbell(5)
    await env.wait_done(budget=60000)
    await env.finish("back_to_back_sends")


@cocotb.test()
async def test_ackreq(dut):
    """Long messages request an ACK on every PSN ending in binary 11, so credits return early."""
    env = Env(dut, seed=110)
    await env.start()
    await env.add_qp(8, pmtu=1, psn=0x10)
    await env.add_qp(9, pmtu=1, psn=0x33)
    await env.mark_setup_done()
    await env.post(8, env.write_wqe(256 * 40 + 17, pieces=5))
    await env.post(9, env.send_wqe(256 * 33, pieces=2))
    await env.wait_done(budget=80000)
    await env.finish("ackreq")


@cocotb.test()
async def test_ackreq_interval(dut):
    """ACKREQ_INTERVAL at 1, 5, 12 and a write of 15 (stored as 12), each over long messages whose
    PSNs cross a multiple of 4,096; LAST packets keep AckReq whatever the interval."""
    env = Env(dut, seed=113)
    await env.start()
    for qpn, psn in ((1, 0xFFF - 40), (2, 0x7FFF - 60), (3, 0xFFFFFF - 30)):
        await env.add_qp(qpn, pmtu=1, psn=psn, ring_log_size=6)
    await env.mark_setup_done()
    for written in (1, 5, 12, 15, 0):
        await env.write(L.REG_ACKREQ_INTERVAL, written)
        env.glb.ackreq_log2 = min(written, L.ACKREQ_LOG2_MAX)
        for qpn in (1, 2, 3):
            await env.post(qpn, env.send_wqe(256 * 20 + 9, pieces=2))
        await env.wait_done(budget=80000)
    await env.finish("ackreq_interval")


@cocotb.test()
async def test_rec_drop(dut):
    """Records of an unknown type are dropped and counted."""
    env = Env(dut, seed=111)
    await env.start()
    await env.add_qp(1, pmtu=1)
    for rtype in (0, 5, 0x80, 0xFF):
        await env.accepted(env.records.send(L.Record(rtype, qpn=1, psn=3)))
    await ClockCycles(dut.clk, 20)
    dropped = await env.read(L.REG_CNT_REC_DROP)
    if dropped != 4:
        env.checker.fault(f"CNT_REC_DROP reads {dropped} after 4 unknown records")
    status = await env.read(L.REG_INT_STATUS)
    if not status & 2:
        env.checker.fault(f"INT_STATUS 0x{status:x} does not show a dropped record")
    await env.write(L.REG_INT_STATUS, 2)
    if (await env.read(L.REG_INT_STATUS)) & 2:
        env.checker.fault("INT_STATUS bit 1 did not clear on a write of one")
    await env.finish("rec_drop", dissect_capture=False)
