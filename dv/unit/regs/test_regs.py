# =============================================================================
# test_regs.py : register map, C header, counters, interrupts and idle
# =============================================================================

import functools
import random
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge
from regs_header import header_values, pack, package_layouts, unpack
from regs_map import (
    MAP_END,
    INT_FIELDS,
    GLOBALS,
    COUNTERS,
    QP_DATA_BASE,
    QP_DATA_WORDS,
    ERR_BASE,
    ERR_KINDS,
    ERR_QP_FIELDS,
    ERR_PSN_FIELDS,
    NUM_CQ,
    CQ_BASE,
    CQ_STRIDE,
    CQ_REGISTERS,
    CMD_WRITE,
    CMD_READ,
    CMD_MODIFY,
    QPS_RTS,
    ACKREQ_LOG2_MAX,
    STATUS_CODES,
    QPC,
    WQE,
    SGE,
    CQE,
    REC,
    mask_of,
    field,
    with_field,
    csum_part,
    ackreq_expected,
)

TOPLEVEL = "lyr_regs"
SOURCES = [
    "rtl/lyr_pkg.sv",
    "rtl/lyr_regs_pkg.sv",
    "rtl/lyr_fifo.sv",
    "rtl/lyr_regs_qpcmd.sv",
    "rtl/lyr_regs_stats.sv",
    "rtl/lyr_regs.sv",
]
PACKAGES = ["rtl/lyr_pkg.sv", "rtl/lyr_regs_pkg.sv"]

PERIOD_PS = 1740
IDLE_LIMIT = 16


@functools.lru_cache(maxsize=None)
def header():
    return header_values(Path.cwd() / "header")


@functools.lru_cache(maxsize=None)
def layouts():
    structs, enums, params = package_layouts(Path.cwd() / "layouts", PACKAGES, "lyr_pkg")
    regs_structs, regs_enums, _ = package_layouts(Path.cwd() / "layouts", PACKAGES, "lyr_regs_pkg")
    structs.update(regs_structs)
    enums.update(regs_enums)
    return structs, enums, params


def struct(name):
    return layouts()[0][name]


# -----------------------------------------------------------------------------
# Bus and neighbours
# -----------------------------------------------------------------------------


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

        # wait states are the access-phase edges at which pready is low
        waits = 0
        while True:
            await ReadOnly()
            if int(dut.pready.value):
                break
            waits += 1
            assert waits < max_wait, f"APB access to {address:#x} never completed"
            await RisingEdge(dut.clk)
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


# State that must hold still while the unit clock would be gated
GATED_STATE = (
    "pready",
    "pslverr",
    "prdata",
    "enable",
    "src_mac",
    "ttl",
    "prescale",
    "ackreq_log",
    "int_status",
    "int_enable",
    "u_db_fifo.count",
    "u_qpcmd.state",
    "u_qpcmd.csum_step",
    "u_stats.bytes_lo",
    "u_stats.bytes_hi",
    "u_stats.bytes_carry",
    "u_stats.bytes_hi_seen",
)
WAKE_INPUTS = ("psel", "qpc_rsp_valid", "hold_ack_valid", "cq_adv_valid", "ev_frame", "ev_qpc_access", "ev_rec_drop")


class Fabric:
    """Scheduler, prefetch, retransmit and context store around the registers.

    It also stands in for the unit clock gate, whose enable is active or any
    input valid: in a cycle where that is low, no state may change.
    """

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.memory = {}
        self.parts = []
        self.after_read = None
        self.events = []
        self.held = set()
        self.ack_delay = 5
        self.read_delay = 3
        self.apply_delay = 2
        self.apply_withheld = False
        self.applied = []
        self.db_ready_rate = 0.3
        self.last_activity = 0
        self.gated_cycles = 0
        self.cycle = 0
        self.frozen = None
        self.state = [self._handle(name) for name in GATED_STATE]
        self.state += [self.dut.u_stats.count[index] for index in range(14)]
        cocotb.start_soon(self.run())

    def _handle(self, path):
        handle = self.dut
        for part in path.split("."):
            handle = getattr(handle, part)
        return handle

    def deposit(self, path, value):
        self._handle(path).value = value
        self.frozen = None

    def check_gate(self):
        snapshot = [int(handle.value) for handle in self.state]
        if self.frozen is not None:
            changed = [name for name, old, new in zip(GATED_STATE, self.frozen, snapshot) if old != new]
            assert snapshot == self.frozen, f"state changed with the clock gated: {changed or 'counters'}"
        self.frozen = None
        dut = self.dut
        wake = any(int(getattr(dut, name).value) for name in WAKE_INPUTS) or int(dut.stat_ev.value) != 0
        if not int(dut.active.value) and not wake:
            self.frozen = snapshot
            self.gated_cycles += 1

    def note(self, event):
        self.events.append(event)
        self.last_activity = self.cycle

    async def run(self):
        dut = self.dut
        hold_layout, qpc_layout = struct("hold_req_t"), struct("qpc_req_t")
        ring_layout, sched_layout = struct("ring_cfg_t"), struct("sched_cfg_t")
        rtx_layout, db_layout = struct("rtx_cfg_t"), struct("doorbell_t")
        rsp_layout = struct("qpc_rsp_t")
        pending_ack = []
        pending_rsp = []
        pending_apply = []
        stall = 0
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            ring_ready = self.rng.random() < 0.5
            rtx_ready = self.rng.random() < 0.5
            qpc_ready = self.rng.random() < 0.6
            db_ready = self.rng.random() < self.db_ready_rate
            dut.ring_cfg_ready.value = int(ring_ready)
            dut.rtx_cfg_ready.value = int(rtx_ready)
            dut.qpc_req_ready.value = int(qpc_ready)
            dut.db_ready.value = int(db_ready)
            dut.hold_ack_valid.value = 0
            dut.qpc_rsp_valid.value = 0
            dut.rtx_cfg_applied.value = 0
            if pending_apply and pending_apply[0][0] <= self.cycle and not self.apply_withheld:
                _, qpn = pending_apply.pop(0)
                dut.rtx_cfg_applied.value = 1
                self.applied.append((self.cycle, qpn))
            if pending_ack and pending_ack[0][0] <= self.cycle:
                _, qpn = pending_ack.pop(0)
                dut.hold_ack_valid.value = 1
                dut.hold_ack_qpn.value = qpn
            if pending_rsp and pending_rsp[0][0] <= self.cycle:
                _, qpn, data = pending_rsp.pop(0)
                dut.qpc_rsp_valid.value = 1
                dut.qpc_rsp.value = pack(rsp_layout, qpn=qpn, rdata=data)
            await ReadOnly()
            if not int(dut.rst_n.value):
                pending_ack.clear()
                pending_rsp.clear()
                pending_apply.clear()
                self.held.clear()
                self.frozen = None
                continue
            self.check_gate()

            # APB completions and event inputs, for the idle figure
            events = any(int(getattr(dut, name).value) for name in EVENT_INPUTS if name != "ev_frame_bytes")
            if int(dut.pready.value) or events or int(dut.cq_stall.value) != stall:
                self.last_activity = self.cycle
            stall = int(dut.cq_stall.value)
            if int(dut.hold_valid.value):
                hold = unpack(hold_layout, int(dut.hold.value))
                self.note(("hold" if hold["set"] else "release", hold["qpn"]))
                if hold["set"]:
                    assert hold["qpn"] not in self.held
                    self.held.add(hold["qpn"])
                    pending_ack.append((self.cycle + self.ack_delay, hold["qpn"]))
                else:
                    assert hold["qpn"] in self.held
                    self.held.discard(hold["qpn"])
            if int(dut.hold_ack_valid.value):
                self.events.append(("ack", int(dut.hold_ack_qpn.value)))
            if qpc_ready and int(dut.qpc_req_valid.value):
                # write data is unknown on a read until the first WRITE command
                bits = str(dut.qpc_req.value)
                req = unpack(qpc_layout, int(bits.translate(str.maketrans("xXzZuUwW-", "000000000")), 2))
                low, width = qpc_layout["wdata"]
                control = bits[: len(bits) - low - width]
                assert set(control) <= {"0", "1"}, f"context request control bits unknown: {control}"
                qpn = req["qpn"]
                assert qpn in self.held, f"context access to QP {qpn} that is not held"
                if req["op"] == 1:
                    lanes = part_mask(req["part"])
                    self.memory[qpn] = (req["wdata"] & lanes) | (self.memory.get(qpn, 0) & ~lanes & QPC_WORD_MASK)
                    self.parts.append(req["part"])
                    self.note(("qpc_write", qpn, req["wdata"]))
                else:
                    assert req["op"] == 0
                    self.note(("qpc_read", qpn))
                    pending_rsp.append((self.cycle + self.read_delay, qpn, self.memory.get(qpn, 0)))
                    if self.after_read:
                        self.after_read(qpn)
            if ring_ready and int(dut.ring_cfg_valid.value):
                ring = unpack(ring_layout, int(dut.ring_cfg.value))
                self.note(("ring", ring["qpn"], ring["base"], ring["log_size"], ring["start_idx"]))
            if int(dut.sched_cfg_valid.value):
                cfg = unpack(sched_layout, int(dut.sched_cfg.value))
                self.note(("sched", cfg["qpn"], cfg["weight"], cfg["weight_wr"], cfg["blocked"]))
            if rtx_ready and int(dut.rtx_cfg_valid.value):
                rtx = unpack(rtx_layout, int(dut.rtx_cfg.value))
                names = ("qpn", "cqn", "pmtu", "timeout", "retry_cnt", "rnr_retry", "psn", "state")
                self.note(("rtx",) + tuple(rtx[name] for name in names))
                pending_apply.append((self.cycle + self.apply_delay, rtx["qpn"]))
            if int(dut.db_valid.value) and db_ready:
                db = unpack(db_layout, int(dut.db.value))
                self.note(("db", db["qpn"], db["pi"]))


# context halves that a write replaces
QPC_WORD_BITS = 512
QPC_WORD_MASK = (1 << QPC_WORD_BITS) - 1
QPC_STATE_HALF = (1 << (QPC_WORD_BITS // 2)) - 1
QPC_SEND_HALF = QPC_WORD_MASK ^ QPC_STATE_HALF


def part_code(name):
    return layouts()[1]["qpc_part_e"][name]


def part_mask(code):
    masks = {
        part_code("QPC_PART_ALL"): QPC_WORD_MASK,
        part_code("QPC_PART_SEND"): QPC_SEND_HALF,
        part_code("QPC_PART_STATE"): QPC_STATE_HALF,
    }
    assert code in masks, f"context write with unknown part {code}"
    return masks[code]


EVENT_INPUTS = ("ev_frame", "ev_frame_bytes", "ev_qpc_access", "ev_rec_drop", "cq_adv_valid", "stat_ev")


def quiet_events(dut):
    for name in EVENT_INPUTS:
        getattr(dut, name).value = 0


def quiet_inputs(dut):
    for name in ("psel", "penable", "pwrite", "paddr", "pwdata", "pprot", "cq_sel", "cq_adv_cqn", "cq_stall"):
        getattr(dut, name).value = 0
    quiet_events(dut)
    dut.pstrb.value = 0xF
    dut.credit_free.value = 4096
    dut.rsp_free.value = 64


async def start(dut, seed):
    cocotb.start_soon(Clock(dut.clk, PERIOD_PS, unit="ps").start())
    quiet_inputs(dut)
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
    await apb.write(0x0040, (new_state << 24) | (code << 16) | qpn)
    await wait_idle(apb)


async def wait_idle(apb):
    for _ in range(400):
        if not (await apb.read(0x0044)) & 1:
            return
    raise AssertionError("QP command did not finish")


async def pulse(dut, **inputs):
    """Drives inputs for one cycle, stat_ev fields by name."""
    layout = struct("stat_ev_t")
    stat = {name: inputs.pop(name) for name in list(inputs) if name in layout}
    if stat:
        dut.stat_ev.value = pack(layout, **stat)
    for name, value in inputs.items():
        getattr(dut, name).value = value
    await RisingEdge(dut.clk)
    dut.stat_ev.value = 0
    for name in inputs:
        getattr(dut, name).value = 0


def error_address(kind, psn=False):
    return ERR_BASE + 8 * kind + (4 if psn else 0)


def header_fields(values, prefix, names):
    """Fields as the header gives them: name -> (low bit, width)."""
    fields = {}
    for name in names:
        shift, mask = values[f"LYR_{prefix}_{name}_SHIFT"], values[f"LYR_{prefix}_{name}_MASK"]
        fields[name] = (shift, bin(mask).count("1"))
    return fields


def named_registers():
    """Every named register, with the offsets, reset values and fields of the
    C header and the access types of the specification: address -> (name,
    access, reset, fields)."""
    values = header()
    registers = {}
    for name, (_, access, _, fields, prefix) in GLOBALS.items():
        if name in ("ID", "VERSION"):
            reset = values[f"LYR_{name}_VALUE"]
        else:
            reset = values.get(f"LYR_{name}_RESET")
        registers[values[f"LYR_REG_{name}"]] = (name, access, reset, header_fields(values, prefix or name, fields))
    for index in range(values["LYR_QP_DATA_WORDS"]):
        registers[values["LYR_REG_QP_DATA"][index]] = (f"QP_DATA{index}", "RW", values["LYR_QP_DATA_RESET"], {"DATA": (0, 32)})
    for kind in range(values["LYR_ERR_FIRST"], values["LYR_ERR_LAST"] + 1):
        qp_fields = header_fields(values, "ERR_QP", ERR_QP_FIELDS)
        psn_fields = header_fields(values, "ERR_PSN", ERR_PSN_FIELDS)
        registers[values["LYR_REG_ERR_QP"][kind]] = (f"ERR{kind}_QP", "W1C", values["LYR_ERR_QP_RESET"], qp_fields)
        registers[values["LYR_REG_ERR_PSN"][kind]] = (f"ERR{kind}_PSN", "RO", values["LYR_ERR_PSN_RESET"], psn_fields)
    for name in COUNTERS:
        registers[values[f"LYR_REG_CNT_{name}"]] = (f"CNT_{name}", "RO", values["LYR_CNT_RESET"], {"COUNT": (0, 32)})
    for cq in range(values["LYR_NUM_CQ"]):
        for name, (_, access, _, fields) in CQ_REGISTERS.items():
            reset = values[f"LYR_CQ_{name}_RESET"]
            fields = header_fields(values, f"CQ_{name}", fields)
            registers[values[f"LYR_REG_CQ_{name}"][cq]] = (f"CQ{cq}_{name}", access, reset, fields)
    return registers


# -----------------------------------------------------------------------------
# C header against the specification and the package
# -----------------------------------------------------------------------------


@cocotb.test(timeout_time=20, timeout_unit="us")
async def test_header(dut):
    """Every offset, field, layout and code of the C header."""
    values = header()
    structs, enums, params = layouts()
    checked = set()

    def expect(name, value):
        assert name in values, f"{name} missing from the header"
        assert values[name] == value, f"{name} is {values[name]:#x}, expected {value:#x}"
        checked.add(name)

    def expect_fields(prefix, fields):
        for field_name, (low, width) in fields.items():
            expect(f"LYR_{prefix}_{field_name}_SHIFT", low)
            expect(f"LYR_{prefix}_{field_name}_MASK", ((1 << width) - 1) << low)

    # registers
    for name, (offset, access, reset, fields, prefix) in GLOBALS.items():
        expect(f"LYR_REG_{name}", offset)
        if name in ("ID", "VERSION"):
            expect(f"LYR_{name}_VALUE", reset)
        elif reset is not None:
            expect(f"LYR_{name}_RESET", reset)
        expect_fields(prefix or name, fields)
    expect("LYR_REG_MAP_END", MAP_END)
    expect("LYR_ACKREQ_INTERVAL_LOG2_MAX", ACKREQ_LOG2_MAX)
    expect("LYR_QP_CMD_WRITE", CMD_WRITE)
    expect("LYR_QP_CMD_READ", CMD_READ)
    expect("LYR_QP_CMD_MODIFY", CMD_MODIFY)
    expect("LYR_QP_DATA_WORDS", QP_DATA_WORDS)
    expect("LYR_QP_DATA_RESET", 0)
    expect("LYR_ERR_FIRST", ERR_KINDS[0])
    expect("LYR_ERR_LAST", ERR_KINDS[-1])
    expect("LYR_ERR_QP_RESET", 0)
    expect("LYR_ERR_PSN_RESET", 0)
    expect_fields("ERR_QP", ERR_QP_FIELDS)
    expect_fields("ERR_PSN", ERR_PSN_FIELDS)
    for name, offset in COUNTERS.items():
        expect(f"LYR_REG_CNT_{name}", offset)
    expect("LYR_CNT_RESET", 0)
    expect("LYR_NUM_CQ", NUM_CQ)
    expect("LYR_CQ_LOG_SIZE_MIN", 4)
    expect("LYR_CQ_LOG_SIZE_MAX", 15)
    for name, (offset, access, reset, fields) in CQ_REGISTERS.items():
        expect(f"LYR_CQ_{name}_RESET", reset)
        expect_fields(f"CQ_{name}", fields)

    indexed = {
        "LYR_REG_QP_DATA": lambda k: QP_DATA_BASE + 4 * k,
        "LYR_REG_ERR_QP": lambda k: error_address(k),
        "LYR_REG_ERR_PSN": lambda k: error_address(k, True),
        "LYR_WQE_SGE_OFS": lambda k: 32 + 16 * k,
    }
    for name, (offset, *_rest) in CQ_REGISTERS.items():
        indexed[f"LYR_REG_CQ_{name}"] = lambda n, offset=offset: CQ_BASE + CQ_STRIDE * n + offset
    for name, rule in indexed.items():
        assert name in values, f"{name} missing from the header"
        for argument, value in values[name].items():
            assert value == rule(argument), f"{name}({argument}) is {value:#x}"
        checked.add(name)

    # host memory and record layouts against the package structs
    def expect_layout(prefix, fields, layout, skip=()):
        named = {key for key in layout if not key.startswith("rsvd") and key not in skip}
        for field_name, (offset, size) in fields.items():
            expect(f"LYR_{prefix}_{field_name}_OFS", offset)
            expect(f"LYR_{prefix}_{field_name}_SIZE", size)
            key = field_name.lower()
            assert layout[key][0] == 8 * offset, f"{prefix} {field_name} at bit {layout[key][0]} in the package"
            assert layout[key][1] <= 8 * size, f"{prefix} {field_name} wider in the package"
            named.discard(key)
        assert not named, f"{prefix} fields of the package missing from the header: {sorted(named)}"

    expect_layout("WQE", WQE, structs["wqe_hdr_t"])
    expect_layout("SGE", SGE, structs["sge_t"])
    expect_layout("CQE", CQE, structs["cqe_t"], skip=("phase",))
    expect_layout("REC", REC, structs["rec_t"])
    expect("LYR_CQE_PHASE_OFS", 31)
    expect("LYR_CQE_PHASE_MASK", 0x80)
    assert structs["cqe_t"]["phase"] == (31 * 8 + 7, 1)

    expect("LYR_WQE_SLOT_BYTES", 64)
    expect("LYR_WQE_SLOTS_MAX", 4)
    expect("LYR_WQE_SGE_MAX", 14)
    expect("LYR_WQE_INLINE_MAX", 224)
    expect("LYR_WQE_DATA_OFS", 32)
    expect("LYR_SGE_BYTES", 16)
    expect("LYR_CQE_BYTES", 32)
    expect("LYR_REC_BYTES", 32)
    expect("LYR_WQE_FLAG_INLINE", 1 << params["WQE_FLAG_INLINE"])
    expect("LYR_WQE_FLAG_SOLICITED", 1 << params["WQE_FLAG_SOLICITED"])

    qpc_layout = {key.split(".")[-1]: value for key, value in structs["qpc_t"].items() if key != "rsvd"}
    assert qpc_layout == QPC, "QP context fields of the package differ from the specification"
    expect("LYR_QPC_BITS", 512)
    for name, (low, width) in QPC.items():
        expect(f"LYR_QPC_{name.upper()}_LSB", low)
        expect(f"LYR_QPC_{name.upper()}_WIDTH", width)

    # codes against the package enums
    for name, value in enums["wqe_op_e"].items():
        expect(f"LYR_WQE_OP_{name.removeprefix('WQE_')}", value)
    for name, value in enums["qp_state_e"].items():
        expect(f"LYR_{name}", value)
    for name, value in enums["rec_type_e"].items():
        expect(f"LYR_{name}", value)
    for name, value in enums["qp_cmd_e"].items():
        if value:
            expect(f"LYR_QP_CMD_{name.removeprefix('QPCMD_')}", value)
    assert sorted(enums["cmpl_status_e"].values()) == sorted(STATUS_CODES.values())
    for name, value in STATUS_CODES.items():
        expect(f"LYR_CST_{name}", value)
    for code in range(1, 6):
        expect(f"LYR_PMTU_{128 << code}", code)

    # the map in the package
    assert params["LYR_ID_VALUE"] == GLOBALS["ID"][2]
    assert params["LYR_VERSION_VALUE"] == GLOBALS["VERSION"][2]
    counter_enum = enums["counter_e"]
    for name, offset in COUNTERS.items():
        assert counter_enum[f"CNT_{name}"] == (offset - 0x100) // 4, f"CNT_{name} at the wrong word"
    assert enums["int_cause_e"] == {f"INT_{name}": low for name, (low, _) in INT_FIELDS.items()} | {
        "INT_CAUSES": len(INT_FIELDS)
    }

    unchecked = sorted(set(values) - checked)
    assert not unchecked, f"header values no test checks: {unchecked}"
    dut._log.info("header: %d values checked", len(checked))


# -----------------------------------------------------------------------------
# Register map through APB
# -----------------------------------------------------------------------------


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_reset_first_access(dut):
    """No completion during reset, and accesses in the first cycle after it."""
    cocotb.start_soon(Clock(dut.clk, PERIOD_PS, unit="ps").start())
    quiet_inputs(dut)
    dut.rst_n.value = 0
    fabric = Fabric(dut, random.Random(11))

    # access phase held through the reset
    dut.psel.value = 1
    dut.penable.value = 1
    dut.pwrite.value = 0
    dut.paddr.value = 0x0000
    for _ in range(5):
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert not int(dut.pready.value), "pready during reset"
        for name in ("db_valid", "hold_valid", "qpc_req_valid", "ring_cfg_valid", "sched_cfg_valid", "rtx_cfg_valid"):
            assert not int(getattr(dut, name).value), f"{name} during reset"
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.pready.value) and int(dut.prdata.value) == GLOBALS["ID"][2] and not int(dut.pslverr.value)
    await RisingEdge(dut.clk)
    dut.psel.value = 0
    dut.penable.value = 0

    # reset in the middle of a command and a doorbell burst
    apb = Apb(dut)
    fabric.ack_delay = 1000
    fabric.db_ready_rate = 0.0
    await apb.write(0x0008, 1)
    await apb.write(0x0018, 0x11)
    await apb.write(0x0040, (CMD_READ << 16) | 9)
    for pi in range(4):
        await apb.write(0x0030, (5 << 16) | pi)
    assert await apb.read(0x0044) == 1
    await pulse(dut, ev_frame=1, ev_frame_bytes=100, nak_seq=1, err_valid=1, err_qpn=3, err_cause=2, err_psn=7)
    dut.rst_n.value = 0
    await RisingEdge(dut.clk)
    await ReadOnly()
    for name in ("pready", "db_valid", "hold_valid", "qpc_req_valid", "ring_cfg_valid", "rtx_cfg_valid", "irq"):
        assert not int(getattr(dut, name).value), f"{name} after reset"
    await RisingEdge(dut.clk)

    # setup phase in the first cycle after the release
    dut.rst_n.value = 1
    data, error, waits = await apb.transfer(0x0018)
    assert (data, error, waits) == (0x40, 0, 1)
    for address in (0x0008, 0x0044, 0x000C, 0x0028, 0x0100, 0x0124, 0x0138, error_address(2)):
        assert await apb.read(address) == 0, f"{address:#x} not reset"


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_access_through_reset(dut):
    """An access whose setup or access phase is held through reset completes with one wait
    state: a read returns the register, a write takes effect and a doorbell is queued once."""
    cocotb.start_soon(Clock(dut.clk, PERIOD_PS, unit="ps").start())
    quiet_inputs(dut)
    fabric = Fabric(dut, random.Random(12))
    fabric.db_ready_rate = 1.0
    apb = Apb(dut)
    cases = (
        ("access", 0x0018, 0x33),
        ("setup", 0x0018, 0x44),
        ("access", 0x0030, (5 << 16) | 7),
        ("setup", 0x0030, (6 << 16) | 9),
        ("access", 0x0018, None),
        ("setup", 0x0000, None),
    )
    for phase, address, data in cases:
        dut.rst_n.value = 0
        dut.psel.value = 1
        dut.penable.value = int(phase == "access")
        dut.pwrite.value = int(data is not None)
        dut.paddr.value = address
        dut.pwdata.value = data or 0
        for _ in range(4):
            await RisingEdge(dut.clk)
            await ReadOnly()
            assert not int(dut.pready.value), "pready during reset"
        await RisingEdge(dut.clk)
        events = len(fabric.events)
        dut.rst_n.value = 1
        dut.penable.value = 1
        await RisingEdge(dut.clk)
        await ReadOnly()
        where = f"{phase} phase at {address:#x} held through reset"
        assert int(dut.pready.value) and not int(dut.pslverr.value), where
        if data is None:
            expected = GLOBALS["ID"][2] if address == 0 else 0x40
            assert int(dut.prdata.value) == expected, f"{where}: read {int(dut.prdata.value):#x}"
        await RisingEdge(dut.clk)
        dut.psel.value = 0
        dut.penable.value = 0
        await RisingEdge(dut.clk)
        if address == 0x0030:
            await ClockCycles(dut.clk, 10)
            doorbells = [event for event in fabric.events[events:] if event[0] == "db"]
            assert doorbells == [("db", data >> 16, data & 0xFFFF)], f"{where}: doorbells {doorbells}"
        elif data is not None:
            assert await apb.read(address) == data, where


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_map(dut):
    """Every header offset through APB: reset value, write mask, W1C,
    write-only, reserved addresses and PSLVERR."""
    apb, fabric = await start(dut, 1)
    registers = named_registers()
    fabric.db_ready_rate = 1.0

    # reset values, and the pattern each write leaves
    for address, (name, access, reset, fields) in registers.items():
        value, error, waits = await apb.transfer(address)
        assert not error and waits == 1, f"{name} read with PSLVERR {error} after {waits} wait states"
        if access == "WO":
            assert value == 0, f"{name} reads {value:#x}"
            continue
        assert value == reset, f"{name} resets to {value:#x}, expected {reset:#x}"

    for address, (name, access, reset, fields) in registers.items():
        if name in ("QP_CMD", "DOORBELL") or name.endswith("LOG_SIZE"):
            continue
        mask = mask_of(fields)
        for pattern in (0xFFFFFFFF, 0x5A5A5A5A, 0xA5A5A5A5, 0):
            data, error, _ = await apb.transfer(address, pattern)
            assert not error, f"{name} write answered PSLVERR"
            value = await apb.read(address)
            if name == "ACKREQ_INTERVAL":
                expected = ackreq_expected(pattern)[0]
            elif access == "RW":
                expected = pattern & mask
            else:
                expected = reset
            assert value == expected, f"{name} after writing {pattern:#x} reads {value:#x}"

    # LOG_SIZE keeps five bits and restarts the producer
    for cq in (0, 17, 31):
        address = CQ_BASE + CQ_STRIDE * cq + 0x08
        await apb.write(address, 0xFFFFFFE7)
        assert await apb.read(address) == 0x07
        await apb.write(address, 4)

    # every other address below the end of the map reads zero and ignores writes
    map_end = header()["LYR_REG_MAP_END"]
    reserved = [address for address in range(0, map_end, 4) if address not in registers]
    assert len(reserved) == map_end // 4 - len(registers)
    for address in reserved:
        data, error, _ = await apb.transfer(address, 0xFFFFFFFF)
        assert not error, f"write of reserved {address:#x} answered PSLVERR"
        data, error, _ = await apb.transfer(address)
        assert data == 0 and not error, f"reserved {address:#x} reads {data:#x}"
    for address, (name, access, reset, fields) in registers.items():
        if access != "WO" and "LOG_SIZE" not in name:
            value = await apb.read(address)
            expected = reset if access != "RW" else 0
            assert value == expected or name == "ACKREQ_INTERVAL", f"{name} reads {value:#x} after the reserved writes"

    # outside the map, and the byte lanes of an address
    for address in (map_end, map_end + 4, 0x2000, 0x8000, 0xFFFC):
        for data in (None, 0xFFFFFFFF):
            _, error, _ = await apb.transfer(address, data)
            assert error, f"no PSLVERR at {address:#x}"
    await apb.write(0x0019, 0x22)
    assert await apb.read(0x001B) == 0x22

    # pstrb and pprot are ignored
    dut.pstrb.value = 0x1
    dut.pprot.value = 0x7
    await apb.write(0x0010, 0x12345678)
    assert await apb.read(0x0010) == 0x12345678
    dut.pstrb.value = 0xF
    dut.pprot.value = 0

    # read-only values come from the inputs
    dut.credit_free.value = 0x1FFF
    dut.rsp_free.value = 0x7F
    assert await apb.read(0x0020) == 0x1FFF
    assert await apb.read(0x0024) == 0x7F
    dut.credit_free.value = 1234
    dut.rsp_free.value = 17
    assert await apb.read(0x0020) == 1234
    assert await apb.read(0x0024) == 17

    # the global configuration follows the registers
    await apb.write(0x0008, 1)
    await apb.write(0x0010, 0x33445566)
    await apb.write(0x0014, 0xABCD1122)
    await apb.write(0x0018, 0x1FF)
    await apb.write(0x001C, 0x12345)
    glb = unpack(struct("glb_cfg_t"), int(dut.glb_cfg.value))
    assert glb == {"enable": 1, "src_mac": 0x112233445566, "ttl": 0xFF, "prescale": 0x2345}


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_status_and_ackreq(dut):
    """STATUS bits from their sources, QP_CMD errors and the AckReq interval."""
    apb, fabric = await start(dut, 6)

    dut.cq_stall.value = 1
    await RisingEdge(dut.clk)
    assert await apb.read(0x000C) == 0x1
    dut.cq_stall.value = 0

    fabric.ack_delay = 30
    await apb.write(0x0040, (CMD_READ << 16) | 77)
    assert await apb.read(0x000C) == 0x2
    assert await apb.read(0x0044) == 1
    _, error, _ = await apb.transfer(0x0040, (CMD_WRITE << 16) | 78)
    assert error, "no PSLVERR for a command while busy"
    await wait_idle(apb)
    assert await apb.read(0x000C) == 0
    assert fabric.held == set()

    # unknown command codes answer PSLVERR and start nothing
    fabric.events.clear()
    for code in (0, 4, 7, 15):
        _, error, _ = await apb.transfer(0x0040, (code << 16) | 5)
        assert error, f"no PSLVERR for command code {code}"
        assert await apb.read(0x0044) == 0
    assert not fabric.events

    # the doorbell queue holds eight
    fabric.db_ready_rate = 0.0
    for pi in range(8):
        await apb.write(0x0030, (3 << 16) | pi)
    assert await apb.read(0x000C) == 0x4
    fabric.db_ready_rate = 1.0
    for _ in range(12):
        await RisingEdge(dut.clk)
    assert await apb.read(0x000C) == 0

    # AckReq interval
    for value in list(range(16)) + [0x35, 0xFFFFFFF0]:
        await apb.write(0x0034, value)
        stored, mask = ackreq_expected(value)
        assert await apb.read(0x0034) == stored
        assert int(dut.ackreq_mask.value) == mask, f"AckReq mask for {value:#x}"
    await apb.write(0x0034, 0)


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_doorbells(dut):
    """Doorbells queue eight deep and wait in the access phase while the queue is full."""
    apb, fabric = await start(dut, 2)
    rng = random.Random(2)
    sent = []
    longest_wait = 0
    for _ in range(200):
        qpn, pi = rng.randrange(1024), rng.randrange(1 << 16)
        sent.append(("db", qpn, pi))
        longest_wait = max(longest_wait, await apb.write(0x0030, (qpn << 16) | pi))
    for _ in range(100):
        await RisingEdge(dut.clk)
    assert [event for event in fabric.events if event[0] == "db"] == sent
    assert longest_wait > 1, "the queue never filled"
    assert await apb.read(0x0030) == 0


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_qp_commands(dut):
    """WRITE, READ and MODIFY hold the QP and fan out in order, with header field positions."""
    apb, fabric = await start(dut, 3)
    rng = random.Random(3)
    values = header()

    def put(word, name, value):
        low, width = values[f"LYR_QPC_{name.upper()}_LSB"], values[f"LYR_QPC_{name.upper()}_WIDTH"]
        return (word & ~(((1 << width) - 1) << low)) | ((value & ((1 << width) - 1)) << low)

    for trial in range(12):
        qpn = rng.randrange(1024)
        fabric.ack_delay = rng.randint(1, 20)
        fabric.read_delay = rng.randint(1, 6)
        image = 0
        for name, (low, width) in QPC.items():
            image = put(image, name, rng.getrandbits(width))
        image = put(image, "state", rng.choice((0, 1, 2, 3, 3, 6)))
        for index in range(16):
            await apb.write(values["LYR_REG_QP_DATA"][index], (image >> (32 * index)) & 0xFFFFFFFF)
        fabric.events.clear()
        await apb.write(0x0040, (CMD_WRITE << 16) | qpn)
        assert await apb.read(0x0044) == 1
        await wait_idle(apb)
        expected = image
        for name in ("msg_ofs", "sge_idx", "sge_ofs", "replay", "horizon"):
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
            await apb.write(0x0080 + 4 * index, 0)
        fabric.events.clear()
        await run_command(apb, CMD_READ, qpn)
        assert fabric.events == [("hold", qpn), ("ack", qpn), ("qpc_read", qpn), ("release", qpn)]
        readback = 0
        for index in range(16):
            readback |= (await apb.read(0x0080 + 4 * index)) << (32 * index)
        assert readback == expected

        # MODIFY changes the state field only, and leaves ERROR and RESET to the move
        new_state = rng.choice((0, 3, 6))
        fabric.events.clear()
        await run_command(apb, CMD_MODIFY, qpn, new_state)
        moved = new_state in (0, 6)
        modified = expected if moved else with_field(expected, "state", new_state)
        rtx = rtx[:-1] + (new_state,)
        accesses = [] if moved else [("qpc_read", qpn), ("qpc_write", qpn, modified)]
        assert fabric.events == [
            ("hold", qpn),
            ("ack", qpn),
            *accesses,
            ("sched", qpn, field(image, "weight"), 0, int(new_state != QPS_RTS)),
            rtx,
            ("release", qpn),
        ]
        assert fabric.memory[qpn] == modified


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_modify_keeps_send_half(dut):
    """A MODIFY writes back only the state half, so a rewind of the send half that
    lands between its read and its write is kept, and a WRITE replaces the whole word."""
    apb, fabric = await start(dut, 17)
    rng = random.Random(17)

    for trial in range(8):
        qpn = rng.randrange(1024)
        fabric.read_delay = rng.randint(1, 6)
        image = rng.getrandbits(QPC_WORD_BITS)
        for index in range(16):
            await apb.write(0x0080 + 4 * index, (image >> (32 * index)) & 0xFFFFFFFF)
        fabric.parts.clear()
        await run_command(apb, CMD_WRITE, qpn)
        assert fabric.parts == [part_code("QPC_PART_ALL")], fabric.parts
        stored = fabric.memory[qpn]

        # the send half changes after the MODIFY has read the word
        rewound = (rng.getrandbits(QPC_WORD_BITS) & QPC_SEND_HALF) | (stored & QPC_STATE_HALF)

        def rewind(read_qpn, qpn=qpn, rewound=rewound):
            if read_qpn == qpn:
                fabric.memory[qpn] = rewound

        fabric.after_read = rewind
        fabric.parts.clear()
        new_state = rng.choice((1, 2, 3))
        await run_command(apb, CMD_MODIFY, qpn, new_state)
        fabric.after_read = None
        assert fabric.parts == [part_code("QPC_PART_STATE")], f"trial {trial}: parts {fabric.parts}"
        assert fabric.memory[qpn] == with_field(rewound, "state", new_state), (
            f"trial {trial}: MODIFY of QP {qpn} did not keep the rewound send half")


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_command_waits_for_applied(dut):
    """A WRITE or MODIFY stays busy, holds its QP and raises no CMD_DONE until its
    configuration record is applied, then finishes two cycles after the pulse."""
    apb, fabric = await start(dut, 11)
    rng = random.Random(11)
    done_bit = header()["LYR_INT_CMD_DONE_MASK"]
    commands = [(CMD_WRITE, QPS_RTS), (CMD_MODIFY, 6), (CMD_MODIFY, 0), (CMD_MODIFY, QPS_RTS)] * 2

    for code, new_state in commands:
        qpn = rng.randrange(1024)
        wait = rng.randint(20, 300)
        fabric.apply_withheld = True
        fabric.events.clear()
        fabric.applied.clear()
        await apb.write(0x0028, done_bit)
        await apb.write(0x0040, (new_state << 24) | (code << 16) | qpn)
        while not any(event[0] == "rtx" for event in fabric.events):
            await RisingEdge(dut.clk)
        sent = fabric.cycle

        # the record is queued but not applied
        while fabric.cycle < sent + wait:
            assert await apb.read(0x0044) == 1, f"command {code} not busy {fabric.cycle - sent} cycles after its record was queued"
        _, error, _ = await apb.transfer(0x0040, (CMD_READ << 16) | qpn)
        assert error, "a second command was taken while the first waited"
        assert ("release", qpn) not in fabric.events, "hold released before the record was applied"
        assert not (await apb.read(0x0028)) & done_bit, "CMD_DONE before the record was applied"
        assert [event[0] for event in fabric.events].count("rtx") == 1

        # busy and CMD_DONE change at the second edge after the pulse
        fabric.apply_withheld = False
        for _ in range(20):
            await RisingEdge(dut.clk)
            await ReadOnly()
            if not int(dut.cmd_busy.value):
                break
        assert fabric.applied and fabric.applied[0][1] == qpn, fabric.applied
        assert fabric.cycle == fabric.applied[0][0] + 2, (
            f"busy cleared in cycle {fabric.cycle}, pulse in cycle {fabric.applied[0][0]}")
        assert int(dut.int_status.value) & done_bit, "CMD_DONE not set when busy cleared"
        assert fabric.events[-1] == ("release", qpn), fabric.events
        await RisingEdge(dut.clk)

    # a READ sends no record and needs no pulse
    fabric.apply_withheld = True
    fabric.events.clear()
    await run_command(apb, CMD_READ, 5)
    assert fabric.events == [("hold", 5), ("ack", 5), ("qpc_read", 5), ("release", 5)]
    fabric.apply_withheld = False


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_cq_table(dut):
    """Producer index and phase follow completions, and LOG_SIZE writes reset them."""
    apb, fabric = await start(dut, 4)
    rng = random.Random(4)
    cq_layout = struct("cq_state_t")
    model = {}
    for cq in range(32):
        log_size = rng.randint(4, 15)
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
        state = unpack(cq_layout, int(dut.cq_state.value))
        entry = model[cq]
        assert state["phase"] == entry["phase"], f"CQ {cq} phase"
        assert state["pi"] == entry["pi"], f"CQ {cq} PI"
        assert state["log_size"] == entry["log_size"]
        assert state["base"] == entry["base"]
        await RisingEdge(dut.clk)
        assert await apb.read(CQ_BASE + 32 * cq + 0x10) == (entry["phase"] << 16) | entry["pi"]
        assert await apb.read(CQ_BASE + 32 * cq) == entry["base"] & 0xFFFFFFFF
    assert await apb.read(0x0114) == 3000

    await apb.write(CQ_BASE + 32 * 3 + 8, 5)
    assert await apb.read(CQ_BASE + 32 * 3 + 0x10) == 0x10000
    assert await apb.read(CQ_BASE + 32 * 3 + 0xC) == 0


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_cq_wrap_sizes(dut):
    """The phase wraps at the reset size, follows every LOG_SIZE rewrite, and a LOG_SIZE
    write meeting an advance of the same CQ wins with its new size."""
    apb, fabric = await start(dut, 5)
    cq, other = 9, 10
    pi_address = CQ_BASE + CQ_STRIDE * cq + 0x10

    async def advance(cqn, count):
        for _ in range(count):
            await pulse(dut, cq_adv_valid=1, cq_adv_cqn=cqn)

    async def expect(cqn, phase, pi):
        dut.cq_sel.value = cqn
        await ReadOnly()
        state = unpack(struct("cq_state_t"), int(dut.cq_state.value))
        assert (state["phase"], state["pi"]) == (phase, pi), f"CQ {cqn} shows {state}, expected {phase} {pi}"
        await RisingEdge(dut.clk)
        assert await apb.read(CQ_BASE + CQ_STRIDE * cqn + 0x10) == (phase << 16) | pi

    # size at reset, with no LOG_SIZE write
    assert await apb.read(CQ_BASE + CQ_STRIDE * cq + 8) == 4
    await advance(cq, 15)
    await expect(cq, 1, 15)
    await advance(cq, 1)
    await expect(cq, 0, 16)
    await advance(cq, 16)
    await expect(cq, 1, 32)

    # a larger size, then a rewrite back to the smallest
    await apb.write(CQ_BASE + CQ_STRIDE * cq + 8, 6)
    assert await apb.read(pi_address) == 0x10000
    await advance(cq, 63)
    await expect(cq, 1, 63)
    await advance(cq, 1)
    await expect(cq, 0, 64)
    await advance(cq, 10)

    # LOG_SIZE write in the cycle of an advance of the same CQ, and of another one
    for advanced in (cq, other):
        dut.psel.value = 1
        dut.penable.value = 0
        dut.pwrite.value = 1
        dut.paddr.value = CQ_BASE + CQ_STRIDE * cq + 8
        dut.pwdata.value = 4
        await RisingEdge(dut.clk)
        dut.penable.value = 1
        await pulse(dut, cq_adv_valid=1, cq_adv_cqn=advanced)
        await RisingEdge(dut.clk)
        dut.psel.value = 0
        dut.penable.value = 0
        await expect(cq, 1, 0)
        if advanced == other:
            await expect(other, 1, 1)
    await advance(cq, 15)
    await expect(cq, 1, 15)
    await advance(cq, 1)
    await expect(cq, 0, 16)


# -----------------------------------------------------------------------------
# Counters, error log and interrupts
# -----------------------------------------------------------------------------

STAT_COUNTERS = {
    "nak_seq": "NAK_SEQ",
    "nak_rnr": "NAK_RNR",
    "nak_remote_access": "NAK_REMOTE_ACCESS",
    "nak_invalid_req": "NAK_INVALID_REQ",
    "nak_remote_op": "NAK_REMOTE_OP",
    "drop_window": "ACK_DROP_WINDOW",
    "drop_state": "ACK_DROP_STATE",
    "timeout": "TIMEOUT",
    "rnr_wait": "RNR_WAIT",
}
PORT_COUNTERS = {"ev_frame": "FRAMES", "ev_qpc_access": "QPC_ACCESS", "ev_rec_drop": "REC_DROP", "cq_adv_valid": "CMPL"}


class CounterModel:
    def __init__(self):
        self.count = {name: 0 for name in COUNTERS if not name.startswith("BYTES")}
        self.bytes = 0
        self.history = {0}

    def add(self, name, step=1):
        self.count[name] = (self.count[name] + step) & 0xFFFFFFFF


async def drive_traffic(dut, rng, model, cycles, rate=0.3):
    layout = struct("stat_ev_t")
    for _ in range(cycles):
        stat = {}
        for name, counter in STAT_COUNTERS.items():
            if rng.random() < rate:
                stat[name] = 1
                model.add(counter)
        if rng.random() < rate:
            stat["retx"] = rng.randint(1, 4096)
            model.add("RETX", stat["retx"])
        dut.stat_ev.value = pack(layout, **stat)
        hits = {port: rng.random() < rate for port in PORT_COUNTERS}
        for port, counter in PORT_COUNTERS.items():
            getattr(dut, port).value = int(hits[port])
            if hits[port]:
                model.add(counter)
        dut.cq_adv_cqn.value = rng.randrange(32)
        if hits["ev_frame"]:
            size = rng.randint(58, 4170)
            dut.ev_frame_bytes.value = size
            model.bytes += size
        else:
            dut.ev_frame_bytes.value = rng.randrange(1 << 13)
        await RisingEdge(dut.clk)
        model.history.add(model.bytes)
    quiet_events(dut)


async def read_bytes(apb):
    low = await apb.read(0x0138)
    return ((await apb.read(0x013C)) << 32) | low


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_counters(dut):
    """Every counter against a model, the 64-bit byte counter across its carry, and wrap."""
    apb, fabric = await start(dut, 5)
    rng = random.Random(5)
    model = CounterModel()

    await drive_traffic(dut, rng, model, 2000)
    await RisingEdge(dut.clk)
    for name, value in model.count.items():
        assert await apb.read(COUNTERS[name]) == value, f"CNT_{name}"
    assert await read_bytes(apb) == model.bytes

    # byte counter started just below the carry, read in pairs while frames arrive
    fabric.deposit("u_stats.bytes_lo", 0xFFFF0000)
    await RisingEdge(dut.clk)
    model.bytes = 0xFFFF0000
    model.history = {model.bytes}
    traffic = cocotb.start_soon(drive_traffic(dut, rng, model, 3000, rate=0.5))
    pairs = []
    while not traffic.done():
        pairs.append(await read_bytes(apb))
    await RisingEdge(dut.clk)
    final = await read_bytes(apb)
    assert final == model.bytes and final >> 32 == 1, f"bytes {final:#x}, model {model.bytes:#x}"
    torn = [value for value in pairs if value not in model.history]
    assert not torn, f"byte counter pairs that never existed: {[hex(value) for value in torn[:4]]}"
    assert any(value >> 32 for value in pairs) and any(not value >> 32 for value in pairs)

    # a frame that carries into the high word on every cycle around a low-word read
    for delay in range(8):
        for _ in range(3):
            await RisingEdge(dut.clk)
        fabric.deposit("u_stats.bytes_lo", 0xFFFFFF00)
        fabric.deposit("u_stats.bytes_hi", 0x20 + delay)
        await RisingEdge(dut.clk)
        before = ((0x20 + delay) << 32) | 0xFFFFFF00
        read = cocotb.start_soon(read_bytes(apb))
        for _ in range(delay):
            await RisingEdge(dut.clk)
        await pulse(dut, ev_frame=1, ev_frame_bytes=0x200)
        value = await read
        assert value in (before, before + 0x200), f"frame {delay} cycles into the read: {value:#x}"

    # event counters wrap at 32 bits
    fabric.frozen = None
    dut.u_stats.count[0].value = 0xFFFFFFFE
    await RisingEdge(dut.clk)
    for _ in range(3):
        await pulse(dut, ev_frame=1, ev_frame_bytes=64)
    await RisingEdge(dut.clk)
    assert await apb.read(COUNTERS["FRAMES"]) == 1


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_error_log(dut):
    """The last error of each kind, overrun, W1C of its flags, and the QP_ERROR cause."""
    apb, fabric = await start(dut, 7)
    rng = random.Random(7)
    for kind in ERR_KINDS:
        qpn, psn = rng.randrange(1024), rng.randrange(1 << 24)
        await pulse(dut, err_valid=1, err_qpn=qpn, err_cause=kind, err_psn=psn)
        assert await apb.read(error_address(kind)) == (1 << 31) | qpn
        assert await apb.read(error_address(kind, True)) == psn
        for other in ERR_KINDS:
            if other > kind:
                assert await apb.read(error_address(other)) == 0
        assert await apb.read(0x0028) == 1 << 5
        await apb.write(0x0028, 1 << 5)

    # a second error of a kind replaces the entry and sets OVERRUN
    for kind in ERR_KINDS:
        qpn, psn = rng.randrange(1024), rng.randrange(1 << 24)
        await pulse(dut, err_valid=1, err_qpn=qpn, err_cause=kind, err_psn=psn)
        assert await apb.read(error_address(kind)) == (3 << 30) | qpn
        assert await apb.read(error_address(kind, True)) == psn

        await apb.write(error_address(kind), 1 << 31)
        assert await apb.read(error_address(kind)) == (1 << 30) | qpn
        await apb.write(error_address(kind, True), 0xFFFFFFFF)
        assert await apb.read(error_address(kind, True)) == psn
        await apb.write(error_address(kind), 1 << 30)
        assert await apb.read(error_address(kind)) == qpn

    # an error logged in the cycle of the clearing write stays valid
    await pulse(dut, err_valid=1, err_qpn=12, err_cause=3, err_psn=99)
    address = error_address(3)
    dut.psel.value = 1
    dut.pwrite.value = 1
    dut.paddr.value = address
    dut.pwdata.value = 3 << 30
    await RisingEdge(dut.clk)
    dut.penable.value = 1
    await pulse(dut, err_valid=1, err_qpn=13, err_cause=3, err_psn=100)
    await RisingEdge(dut.clk)
    dut.psel.value = 0
    dut.penable.value = 0
    assert await apb.read(address) == (3 << 30) | 13
    assert await apb.read(error_address(3, True)) == 100


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_interrupts(dut):
    """Raise, mask and clear of every interrupt cause."""
    apb, fabric = await start(dut, 8)
    values = header()
    causes = {
        "CQ_STALL": [{"cq_stall": 1}],
        "REC_DROP": [{"ev_rec_drop": 1}],
        "ACK_DROP": [{"drop_window": 1}, {"drop_state": 1}],
        "NAK": [{name: 1} for name in STAT_COUNTERS if name.startswith("nak_")],
        "TIMEOUT": [{"timeout": 1}],
        "QP_ERROR": [{"err_valid": 1, "err_qpn": 4, "err_cause": 5, "err_psn": 6}],
        "CMD_DONE": ["command"],
    }
    assert sorted(causes) == sorted(INT_FIELDS)
    everything = mask_of(INT_FIELDS)

    for cause, stimuli in causes.items():
        bit = values[f"LYR_INT_{cause}_MASK"]
        for stimulus in stimuli:
            if stimulus == "command":
                await run_command(apb, CMD_READ, 21)
            else:
                await pulse(dut, **stimulus)
            assert await apb.read(0x0028) == bit, f"{cause} not raised by {stimulus}"
            assert not int(dut.irq.value)
            await apb.write(0x002C, everything & ~bit)
            assert not int(dut.irq.value), f"{cause} not masked"
            await apb.write(0x002C, bit)
            assert int(dut.irq.value), f"{cause} does not drive irq"
            await apb.write(0x0028, everything & ~bit)
            assert await apb.read(0x0028) == bit
            await apb.write(0x0028, bit)
            assert await apb.read(0x0028) == 0
            assert not int(dut.irq.value)
            await apb.write(0x002C, 0)

    # events without a cause
    await pulse(dut, rnr_wait=1, retx=77, ev_frame=1, ev_frame_bytes=60, ev_qpc_access=1, cq_adv_valid=1)
    await RisingEdge(dut.clk)
    assert await apb.read(0x0028) == 0

    # the stall cause stays set while the stall lasts
    dut.cq_stall.value = 1
    await RisingEdge(dut.clk)
    await apb.write(0x0028, 1)
    assert await apb.read(0x0028) == 1
    dut.cq_stall.value = 0
    await apb.write(0x0028, 1)
    assert await apb.read(0x0028) == 0

    # an event in the cycle of the clearing write stays set
    await pulse(dut, timeout=1)
    dut.psel.value = 1
    dut.pwrite.value = 1
    dut.paddr.value = 0x0028
    dut.pwdata.value = everything
    await RisingEdge(dut.clk)
    dut.penable.value = 1
    await pulse(dut, timeout=1)
    await RisingEdge(dut.clk)
    dut.psel.value = 0
    dut.penable.value = 0
    assert await apb.read(0x0028) == values["LYR_INT_TIMEOUT_MASK"]


# -----------------------------------------------------------------------------
# Idle
# -----------------------------------------------------------------------------


async def idle_cycles(dut, fabric, limit=200):
    """Cycles from the last APB completion, event or fan-out handshake until
    active falls."""
    for _ in range(limit):
        await RisingEdge(dut.clk)
        await ReadOnly()
        if not int(dut.active.value):
            return fabric.cycle - fabric.last_activity
    raise AssertionError("active never fell")


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_idle(dut):
    """active falls within 16 cycles of the last access and fan-out."""
    apb, fabric = await start(dut, 9)
    rng = random.Random(9)
    figures = {}

    async def measure(label, action):
        await action()
        figures[label] = await idle_cycles(dut, fabric)
        for _ in range(20):
            await RisingEdge(dut.clk)

    async def register_write():
        await apb.write(0x0018, 0x20)

    async def register_read():
        await apb.read(0x0100)

    async def doorbells():
        fabric.db_ready_rate = 0.2
        for pi in range(12):
            await apb.write(0x0030, (7 << 16) | pi)

    async def commands():
        for code in (CMD_WRITE, CMD_READ, CMD_MODIFY):
            await apb.write(0x0040, (QPS_RTS << 24) | (code << 16) | 33)
            await wait_idle(apb)

    async def traffic():
        await drive_traffic(dut, rng, CounterModel(), 300, rate=0.5)

    async def byte_carry():
        fabric.deposit("u_stats.bytes_lo", 0xFFFFFFF0)
        await RisingEdge(dut.clk)
        await pulse(dut, ev_frame=1, ev_frame_bytes=4000)

    async def stall():
        dut.cq_stall.value = 1
        await RisingEdge(dut.clk)

    for label, action in (
        ("register write", register_write),
        ("register read", register_read),
        ("doorbells", doorbells),
        ("QP commands", commands),
        ("event traffic", traffic),
        ("byte carry", byte_carry),
        ("CQ stall held", stall),
    ):
        await measure(label, action)

    assert fabric.gated_cycles > 100, f"the clock gate check ran {fabric.gated_cycles} times"
    for label, cycles in figures.items():
        dut._log.info("idle after %s: %d cycles", label, cycles)
    worst = max(figures.values())
    dut._log.info("idle: worst %d cycles, limit %d", worst, IDLE_LIMIT)
    assert worst <= IDLE_LIMIT, figures
