# =============================================================================
# test_regs.py : register map, doorbells, QP commands and CQ table
# =============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

TOPLEVEL = "lyr_regs"
SOURCES = ["rtl/lyr_pkg.sv", "rtl/lyr_fifo.sv", "rtl/lyr_regs_qpcmd.sv", "rtl/lyr_regs.sv"]

PERIOD_PS = 1740

# register map
ID, VERSION, CTRL, STATUS = 0x00, 0x04, 0x08, 0x0C
SRC_MAC_LO, SRC_MAC_HI, IP_TTL, TICK_PRESCALE = 0x10, 0x14, 0x18, 0x1C
CREDIT_FREE, RSP_FREE, INT_STATUS, INT_ENABLE = 0x20, 0x24, 0x28, 0x2C
DOORBELL, QP_CMD, QP_CMD_STATUS, QP_DATA = 0x30, 0x40, 0x44, 0x80
CNT_FRAMES, CNT_QPC_ACCESS, CNT_REC_DROP = 0x100, 0x104, 0x108
CQ_BASE = 0x1000

CMD_WRITE, CMD_READ, CMD_MODIFY = 1, 2, 3
QPS_RTS = 3
OP_READ, OP_WRITE = 0, 1

# QP context fields: name -> (low bit, width)
QPC = {
    "state": (0, 3),
    "pmtu": (3, 3),
    "dest_qpn": (6, 24),
    "pkey": (30, 16),
    "dst_mac": (46, 48),
    "src_ip": (94, 32),
    "dst_ip": (126, 32),
    "udp_sport": (158, 16),
    "tos": (174, 8),
    "weight": (182, 4),
    "cqn": (186, 5),
    "ring_base": (191, 56),
    "ring_log_size": (247, 4),
    "timeout": (251, 5),
    "retry_cnt": (256, 3),
    "rnr_retry": (259, 3),
    "max_rd": (262, 5),
    "ip_csum_part": (267, 16),
    "sge_ofs": (404, 32),
    "sge_idx": (436, 4),
    "msg_ofs": (440, 32),
    "wqe_idx": (472, 16),
    "psn": (488, 24),
}


def field(word, name):
    low, width = QPC[name]
    return (word >> low) & ((1 << width) - 1)


def with_field(word, name, value):
    low, width = QPC[name]
    mask = ((1 << width) - 1) << low
    return (word & ~mask) | ((value << low) & mask)


def bits(value, low, width):
    return (value >> low) & ((1 << width) - 1)


def csum_part(word):
    """Folded ones' complement sum, written from the IPv4 header rule."""
    src, dst = field(word, "src_ip"), field(word, "dst_ip")
    total = 0x4500 + field(word, "tos") + 0x4000 + 0x0011
    total += (src >> 16) + (src & 0xFFFF) + (dst >> 16) + (dst & 0xFFFF)
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return total


class Apb:
    def __init__(self, dut):
        self.dut = dut

    async def transfer(self, address, data=None, max_wait=200):
        dut = self.dut
        dut.psel.value = 1
        dut.penable.value = 0
        dut.pwrite.value = int(data is not None)
        dut.paddr.value = address
        dut.pwdata.value = 0 if data is None else data
        await RisingEdge(dut.clk)
        dut.penable.value = 1
        waits = 0
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.pready.value):
                break
            waits += 1
            assert waits < max_wait, f"APB access to {address:#x} never completed"
        result = int(dut.prdata.value), int(dut.pslverr.value), waits
        await RisingEdge(dut.clk)
        dut.psel.value = 0
        dut.penable.value = 0
        return result

    async def read(self, address):
        data, error, _ = await self.transfer(address)
        assert not error, f"read of {address:#x} answered PSLVERR"
        return data

    async def write(self, address, data):
        _, error, waits = await self.transfer(address, data)
        assert not error, f"write of {address:#x} answered PSLVERR"
        return waits


class Fabric:
    """Scheduler, prefetch, retransmit and context store around the registers."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.memory = {}
        self.events = []
        self.held = set()
        self.ack_delay = 5
        self.read_delay = 3
        cocotb.start_soon(self.run())

    async def run(self):
        dut = self.dut
        pending_ack = []
        pending_rsp = []
        cycle = 0
        while True:
            await RisingEdge(dut.clk)
            cycle += 1
            ring_ready = self.rng.random() < 0.5
            rtx_ready = self.rng.random() < 0.5
            qpc_ready = self.rng.random() < 0.6
            dut.ring_cfg_ready.value = int(ring_ready)
            dut.rtx_cfg_ready.value = int(rtx_ready)
            dut.qpc_req_ready.value = int(qpc_ready)
            dut.db_ready.value = int(self.rng.random() < 0.3)
            dut.hold_ack_valid.value = 0
            dut.qpc_rsp_valid.value = 0
            if pending_ack and pending_ack[0][0] <= cycle:
                _, qpn = pending_ack.pop(0)
                dut.hold_ack_valid.value = 1
                dut.hold_ack_qpn.value = qpn
            if pending_rsp and pending_rsp[0][0] <= cycle:
                _, qpn, data = pending_rsp.pop(0)
                dut.qpc_rsp_valid.value = 1
                dut.qpc_rsp.value = (qpn << 512) | data
            await ReadOnly()
            if not int(dut.rst_n.value):
                continue
            if int(dut.hold_valid.value):
                hold = int(dut.hold.value)
                qpn, set_hold = bits(hold, 1, 10), hold & 1
                self.events.append(("hold" if set_hold else "release", qpn))
                if set_hold:
                    assert qpn not in self.held
                    self.held.add(qpn)
                    pending_ack.append((cycle + self.ack_delay, qpn))
                else:
                    assert qpn in self.held
                    self.held.discard(qpn)
            if int(dut.hold_ack_valid.value):
                self.events.append(("ack", int(dut.hold_ack_qpn.value)))
            if qpc_ready and int(dut.qpc_req_valid.value):
                req = int(dut.qpc_req.value)
                op, qpn, data = bits(req, 522, 2), bits(req, 512, 10), bits(req, 0, 512)
                assert qpn in self.held, f"context access to QP {qpn} that is not held"
                if op == OP_WRITE:
                    self.memory[qpn] = data
                    self.events.append(("qpc_write", qpn, data))
                else:
                    assert op == OP_READ
                    self.events.append(("qpc_read", qpn))
                    pending_rsp.append((cycle + self.read_delay, qpn, self.memory.get(qpn, 0)))
            if ring_ready and int(dut.ring_cfg_valid.value):
                ring = int(dut.ring_cfg.value)
                self.events.append(("ring", bits(ring, 76, 10), bits(ring, 20, 56), bits(ring, 16, 4), bits(ring, 0, 16)))
            if int(dut.sched_cfg_valid.value):
                cfg = int(dut.sched_cfg.value)
                self.events.append(("sched", bits(cfg, 6, 10), bits(cfg, 2, 4), bits(cfg, 1, 1), bits(cfg, 0, 1)))
            if rtx_ready and int(dut.rtx_cfg_valid.value):
                rtx = int(dut.rtx_cfg.value)
                self.events.append(
                    (
                        "rtx",
                        bits(rtx, 46, 10),
                        bits(rtx, 41, 5),
                        bits(rtx, 38, 3),
                        bits(rtx, 33, 5),
                        bits(rtx, 30, 3),
                        bits(rtx, 27, 3),
                        bits(rtx, 3, 24),
                        bits(rtx, 0, 3),
                    )
                )
            if int(dut.db_valid.value) and int(dut.db_ready.value):
                db = int(dut.db.value)
                self.events.append(("db", bits(db, 16, 10), bits(db, 0, 16)))


async def start(dut, seed):
    cocotb.start_soon(Clock(dut.clk, PERIOD_PS, unit="ps").start())
    for name in ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot", "cq_sel", "cq_adv_valid", "cq_adv_cqn"):
        getattr(dut, name).value = 0
    for name in ("credit_free", "rsp_free", "cq_stall", "ev_frame", "ev_qpc_access", "ev_rec_drop"):
        getattr(dut, name).value = 0
    dut.pstrb.value = 0xF
    dut.credit_free.value = 4096
    dut.rsp_free.value = 64
    dut.rst_n.value = 0
    fabric = Fabric(dut, random.Random(seed))
    for _ in range(4):
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert not int(dut.pready.value)
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    return Apb(dut), fabric


async def run_command(apb, code, qpn, new_state=0):
    await apb.write(QP_CMD, (new_state << 24) | (code << 16) | qpn)
    await wait_idle(apb)


async def wait_idle(apb):
    for _ in range(400):
        if not (await apb.read(QP_CMD_STATUS)) & 1:
            return
    raise AssertionError("QP command did not finish")


@cocotb.test()
async def test_map(dut):
    """Reset values, read and write access, unmapped and out-of-range addresses."""
    apb, fabric = await start(dut, 1)

    # an access offered in the first cycle after reset completes
    data, error, _ = await apb.transfer(ID)
    assert data == 0x4C595254 and not error
    expected = {
        VERSION: 0x00010000,
        CTRL: 0,
        STATUS: 0,
        SRC_MAC_LO: 0,
        SRC_MAC_HI: 0,
        IP_TTL: 64,
        TICK_PRESCALE: 589,
        CREDIT_FREE: 4096,
        RSP_FREE: 64,
        INT_STATUS: 0,
        INT_ENABLE: 0,
        QP_CMD_STATUS: 0,
        CNT_FRAMES: 0,
        CQ_BASE + 32 * 7 + 0x8: 4,
        CQ_BASE + 32 * 7 + 0x10: 0x10000,
    }
    for address, value in expected.items():
        assert await apb.read(address) == value, f"reset value of {address:#x}"

    await apb.write(CTRL, 0xFFFFFFFF)
    await apb.write(SRC_MAC_LO, 0x33445566)
    await apb.write(SRC_MAC_HI, 0xABCD1122)
    await apb.write(IP_TTL, 0x1FF)
    await apb.write(TICK_PRESCALE, 0x12345)
    await apb.write(ID, 0)
    await apb.write(0x0F0, 0x1234)
    assert await apb.read(CTRL) == 1
    assert await apb.read(SRC_MAC_HI) == 0x1122
    assert await apb.read(IP_TTL) == 0xFF
    assert await apb.read(TICK_PRESCALE) == 0x2345
    assert await apb.read(ID) == 0x4C595254
    assert await apb.read(0x0F0) == 0
    assert await apb.read(0x13FC) == 0
    glb = int(dut.glb_cfg.value)
    assert bits(glb, 0, 16) == 0x2345 and bits(glb, 16, 8) == 0xFF
    assert bits(glb, 24, 48) == 0x112233445566 and bits(glb, 72, 1) == 1

    for address in (0x1400, 0x2000, 0xFFFC):
        _, error, _ = await apb.transfer(address)
        assert error, f"no PSLVERR at {address:#x}"
        _, error, _ = await apb.transfer(address, 1)
        assert error

    for index in range(16):
        await apb.write(QP_DATA + 4 * index, 0x1000 + index)
    for index in range(16):
        assert await apb.read(QP_DATA + 4 * index) == 0x1000 + index

    dut.credit_free.value = 1234
    dut.rsp_free.value = 17
    assert await apb.read(CREDIT_FREE) == 1234
    assert await apb.read(RSP_FREE) == 17


@cocotb.test()
async def test_doorbells(dut):
    """Doorbells queue eight deep and wait in the access phase while the queue is full."""
    apb, fabric = await start(dut, 2)
    rng = random.Random(2)
    sent = []
    longest_wait = 0
    for _ in range(200):
        qpn, pi = rng.randrange(1024), rng.randrange(1 << 16)
        sent.append(("db", qpn, pi))
        longest_wait = max(longest_wait, await apb.write(DOORBELL, (qpn << 16) | pi))
    for _ in range(100):
        await RisingEdge(dut.clk)
    assert [event for event in fabric.events if event[0] == "db"] == sent
    assert longest_wait > 0, "the queue never filled"
    assert await apb.read(DOORBELL) == 0


@cocotb.test()
async def test_qp_commands(dut):
    """WRITE, READ and MODIFY hold the QP and fan out in order."""
    apb, fabric = await start(dut, 3)
    rng = random.Random(3)
    for trial in range(12):
        qpn = rng.randrange(1024)
        fabric.ack_delay = rng.randint(1, 20)
        fabric.read_delay = rng.randint(1, 6)
        image = rng.getrandbits(512)
        image = with_field(image, "state", rng.choice((0, 1, 2, 3, 3, 6)))
        for index in range(16):
            await apb.write(QP_DATA + 4 * index, (image >> (32 * index)) & 0xFFFFFFFF)
        fabric.events.clear()
        await apb.write(QP_CMD, (CMD_WRITE << 16) | qpn)
        assert await apb.read(QP_CMD_STATUS) == 1
        assert await apb.read(STATUS) & 2
        _, error, _ = await apb.transfer(QP_CMD, (CMD_READ << 16) | qpn)
        assert error, "no PSLVERR for a command while busy"
        await wait_idle(apb)
        expected = image
        for name in ("msg_ofs", "sge_idx", "sge_ofs"):
            expected = with_field(expected, name, 0)
        expected = with_field(expected, "ip_csum_part", csum_part(image))
        state = field(image, "state")
        rtx = ("rtx", qpn, field(image, "cqn"), field(image, "pmtu"), field(image, "timeout"))
        rtx += (field(image, "retry_cnt"), field(image, "rnr_retry"), field(image, "psn"), state)
        assert fabric.events == [
            ("hold", qpn),
            ("ack", qpn),
            ("qpc_write", qpn, expected),
            ("ring", qpn, field(image, "ring_base"), field(image, "ring_log_size"), field(image, "wqe_idx")),
            ("sched", qpn, field(image, "weight"), 1, int(state != QPS_RTS)),
            rtx,
            ("release", qpn),
        ], f"trial {trial}: {fabric.events}"

        # READ returns the stored word into QP_DATA
        for index in range(16):
            await apb.write(QP_DATA + 4 * index, 0)
        fabric.events.clear()
        await run_command(apb, CMD_READ, qpn)
        assert fabric.events == [("hold", qpn), ("ack", qpn), ("qpc_read", qpn), ("release", qpn)]
        readback = 0
        for index in range(16):
            readback |= (await apb.read(QP_DATA + 4 * index)) << (32 * index)
        assert readback == expected

        # MODIFY changes the state field only
        new_state = rng.choice((0, 3, 6))
        fabric.events.clear()
        await run_command(apb, CMD_MODIFY, qpn, new_state)
        modified = with_field(expected, "state", new_state)
        rtx = rtx[:-1] + (new_state,)
        assert fabric.events == [
            ("hold", qpn),
            ("ack", qpn),
            ("qpc_read", qpn),
            ("qpc_write", qpn, modified),
            ("sched", qpn, field(image, "weight"), 0, int(new_state != QPS_RTS)),
            rtx,
            ("release", qpn),
        ]
        assert fabric.memory[qpn] == modified

    # an unknown command code is ignored
    fabric.events.clear()
    await apb.write(QP_CMD, (7 << 16) | 5)
    assert await apb.read(QP_CMD_STATUS) == 0
    assert not fabric.events


@cocotb.test()
async def test_cq_table(dut):
    """Producer index and phase follow completions, and LOG_SIZE writes reset them."""
    apb, fabric = await start(dut, 4)
    rng = random.Random(4)
    model = {}
    for cq in range(32):
        log_size = rng.randint(4, 16)
        base = rng.getrandbits(64) & ~0x1F
        await apb.write(CQ_BASE + 32 * cq, (base & 0xFFFFFFFF) | 0x1F)
        await apb.write(CQ_BASE + 32 * cq + 4, base >> 32)
        await apb.write(CQ_BASE + 32 * cq + 8, log_size)
        await apb.write(CQ_BASE + 32 * cq + 12, rng.randrange(1 << 16))
        model[cq] = {"base": base, "log_size": log_size, "pi": 0, "phase": 1}

    # wraps are reached on small CQs, so bias the advances towards them
    small = [cq for cq in range(32) if model[cq]["log_size"] <= 6]
    toggles = 0
    for _ in range(3000):
        cq = rng.choice(small) if small and rng.random() < 0.7 else rng.randrange(32)
        dut.cq_adv_valid.value = 1
        dut.cq_adv_cqn.value = cq
        await RisingEdge(dut.clk)
        entry = model[cq]
        entry["pi"] = (entry["pi"] + 1) & 0xFFFF
        if entry["pi"] % (1 << entry["log_size"]) == 0:
            entry["phase"] ^= 1
            toggles += 1
        dut.cq_adv_valid.value = 0
        if rng.random() < 0.2:
            await RisingEdge(dut.clk)
    dut.cq_adv_valid.value = 0
    assert toggles > 10

    for cq in range(32):
        dut.cq_sel.value = cq
        await ReadOnly()
        state = int(dut.cq_state.value)
        entry = model[cq]
        assert bits(state, 0, 1) == entry["phase"], f"CQ {cq} phase"
        assert bits(state, 17, 16) == entry["pi"], f"CQ {cq} PI"
        assert bits(state, 33, 5) == entry["log_size"]
        assert bits(state, 38, 64) == entry["base"]
        await RisingEdge(dut.clk)
        assert await apb.read(CQ_BASE + 32 * cq + 0x10) == (entry["phase"] << 16) | entry["pi"]
        assert await apb.read(CQ_BASE + 32 * cq) == entry["base"] & 0xFFFFFFFF

    await apb.write(CQ_BASE + 32 * 3 + 8, 5)
    assert await apb.read(CQ_BASE + 32 * 3 + 0x10) == 0x10000
    assert await apb.read(CQ_BASE + 32 * 3 + 0xC) == 0


@cocotb.test()
async def test_counters_and_irq(dut):
    """Event counters, sticky interrupt causes and the irq output."""
    apb, fabric = await start(dut, 5)
    rng = random.Random(5)
    counts = [0, 0, 0]
    for _ in range(500):
        events = [rng.random() < 0.5 for _ in range(3)]
        dut.ev_frame.value = int(events[0])
        dut.ev_qpc_access.value = int(events[1])
        dut.ev_rec_drop.value = int(events[2])
        counts = [count + int(event) for count, event in zip(counts, events)]
        await RisingEdge(dut.clk)
    dut.ev_frame.value = 0
    dut.ev_qpc_access.value = 0
    dut.ev_rec_drop.value = 0
    assert [await apb.read(address) for address in (CNT_FRAMES, CNT_QPC_ACCESS, CNT_REC_DROP)] == counts
    assert await apb.read(INT_STATUS) == 2
    assert not int(dut.irq.value)
    await apb.write(INT_ENABLE, 3)
    assert int(dut.irq.value)
    await apb.write(INT_STATUS, 2)
    assert await apb.read(INT_STATUS) == 0
    assert not int(dut.irq.value)

    # the stall cause stays set while the stall lasts
    dut.cq_stall.value = 1
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    assert await apb.read(STATUS) == 1
    await apb.write(INT_STATUS, 1)
    assert await apb.read(INT_STATUS) == 1
    dut.cq_stall.value = 0
    await apb.write(INT_STATUS, 1)
    assert await apb.read(INT_STATUS) == 0
    await apb.write(INT_ENABLE, 0)

    # idle once nothing is pending
    for _ in range(4):
        await RisingEdge(dut.clk)
    await ReadOnly()
    assert not int(dut.active.value)
