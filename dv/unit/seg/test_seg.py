# =============================================================================
# test_seg.py : segmenter unit tests
# =============================================================================

import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from seg_env import Bench, Knobs, get, start_clock
from seg_model import (
    FLAG_INLINE,
    FLAG_SOLICITED,
    GNT_HOLD_ACK,
    INLINE_MAX,
    ISS_HOLD_ACK,
    ISS_MESSAGE,
    ISS_REPLAY,
    OP,
    PSN_MOD,
    QPC_READ,
    QPC_REQ,
    REQUEST_OPCODES,
    WQE_READ,
    WQE_SEND,
    WQE_WRITE,
    QpContext,
    SegmenterModel,
    Sge,
    Wqe,
    before_horizon,
    ceil_div,
    hdr_view,
    issue_view,
    mtu_of,
)

TOPLEVEL = "lyr_segmenter"
SOURCES = [
    "rtl/lyr_pkg.sv",
    "rtl/lyr_fifo.sv",
    "rtl/lyr_skid.sv",
    "rtl/lyr_ram_1r1w.sv",
    "rtl/lyr_seg_pkg.sv",
    "rtl/lyr_seg_front.sv",
    "rtl/lyr_seg_capture.sv",
    "rtl/lyr_seg_decide.sv",
    "rtl/lyr_seg_prep.sv",
    "rtl/lyr_seg_walk.sv",
    "rtl/lyr_seg_retire.sv",
    "rtl/lyr_segmenter.sv",
]

# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------

# request packets that neither end a message nor are Read requests
INSIDE_OPCODES = {OP[name] for name in ("SEND_FIRST", "SEND_MIDDLE", "WRITE_FIRST", "WRITE_MIDDLE")}


def static_fields(rng, qpn):
    return {
        "dest_qpn": rng.getrandbits(24),
        "pkey": 0xFFFF,
        "dst_mac": rng.getrandbits(48),
        "src_ip": rng.getrandbits(32),
        "dst_ip": rng.getrandbits(32),
        "udp_sport": 0xC000 | qpn,
        "tos": rng.getrandbits(8),
        "ip_csum_part": rng.getrandbits(16),
    }


def make_contexts(rng, qpns, pmtu_of, psn_of=None):
    contexts = {}
    for qpn in qpns:
        start = rng.getrandbits(16)
        psn = psn_of(qpn) if psn_of else rng.getrandbits(24)
        contexts[qpn] = QpContext(qpn=qpn, pmtu=pmtu_of(qpn), psn=psn, wqe_idx=start, static=static_fields(rng, qpn))
    return contexts


def slots_for(data_bytes):
    return 1 if data_bytes <= 32 else 1 + ceil_div(data_bytes - 32, 64)


def split_sges(rng, length, count, offsets=None, zero_rate=0.0):
    """SGEs whose lengths add up to the message, at random or given host offsets."""
    cuts = sorted(rng.randint(0, length) for _ in range(count - 1))
    sizes = [b - a for a, b in zip([0] + cuts, cuts + [length])]
    sges = []
    for number, size in enumerate(sizes):
        if zero_rate and rng.random() < zero_rate and number < count - 1:
            sges.append(Sge(rng.getrandbits(40) << 12, 0, rng.getrandbits(32)))
        offset = offsets[number] if offsets else rng.getrandbits(12)
        base = (rng.getrandbits(40) << 12) | offset
        sges.append(Sge(base, size, rng.getrandbits(32)))
    return sges[:14]


def sgl_wqe(rng, opcode, length, max_sges=4, flags=0, offsets=None, zero_rate=0.0):
    count = rng.randint(1, max_sges)
    sges = split_sges(rng, length, count, offsets, zero_rate)
    covered = sum(sge.length for sge in sges)
    if covered < length:
        sges[-1].length += length - covered
    return Wqe(
        opcode=opcode,
        length=length,
        flags=flags,
        remote_addr=rng.getrandbits(64),
        rkey=rng.getrandbits(32),
        sges=sges,
        slots=slots_for(16 * len(sges)),
    )


def inline_wqe(rng, opcode, length, flags=0):
    data = bytes(rng.getrandbits(8) for _ in range(length))
    return Wqe(
        opcode=opcode,
        length=length,
        flags=flags | FLAG_INLINE,
        remote_addr=rng.getrandbits(64),
        rkey=rng.getrandbits(32),
        inline=data,
        slots=slots_for(length),
    )


def read_wqe(rng, length):
    return Wqe(
        opcode=WQE_READ,
        length=length,
        remote_addr=rng.getrandbits(64),
        rkey=rng.getrandbits(32),
        sges=[Sge(rng.getrandbits(52), length, rng.getrandbits(32))],
        slots=1,
    )


def number_ring(contexts, wqes):
    for qpn, items in wqes.items():
        index = contexts[qpn].wqe_idx
        for wqe in items:
            wqe.wqe_idx = index
            index = (index + wqe.slots) % (1 << 16)


def build_cmds(rng, qpns, count, max_len):
    cmds = []
    for _ in range(count):
        is_read = rng.random() < 0.6
        cmds.append(
            {
                "is_read": int(is_read),
                "qpn": rng.choice(qpns),
                "psn": rng.getrandbits(24),
                "msn": rng.getrandbits(24),
                "syndrome": rng.getrandbits(8),
                "addr": rng.getrandbits(64),
                "length": rng.randint(0, max_len) if is_read else 0,
                "lkey": rng.getrandbits(32),
            }
        )
    return cmds


# -----------------------------------------------------------------------------
# Run and compare
# -----------------------------------------------------------------------------


async def reset(dut, bench, cycles=5):
    dut.rst_n.value = 0
    bench.idle_inputs()
    await ClockCycles(dut.clk, cycles)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1


def dma_groups(cmds):
    groups, current = [], []
    for cmd in cmds:
        if cmd["first"] and current:
            groups.append(current)
            current = []
        current.append(cmd)
        if cmd["last"]:
            groups.append(current)
            current = []
    if current:
        groups.append(current)
    return groups


def compare(log, name, seen, expected, view=lambda item: item):
    if len(seen) != len(expected):
        log.error("%s: %d seen, %d expected", name, len(seen), len(expected))
    for number, (got, want) in enumerate(zip(seen, expected)):
        if view(got) != view(want):
            diff = {key: (view(got).get(key), value) for key, value in view(want).items() if view(got).get(key) != value}
            log.error("%s %d differs (seen, expected): %s", name, number, diff)
            return False
    return len(seen) == len(expected)


def check(dut, bench, contexts, wqes, builds):
    log = dut._log
    model = SegmenterModel(contexts, wqes, bench.k.ackreq_bits)
    credits = list(bench.credit_log)
    for kind, qpn in bench.grant_log:
        model.grant(kind, qpn, credits)
    for cmd in builds:
        model.build(cmd)

    ok = not bench.errors
    for text in bench.errors:
        log.error(text)
    if credits:
        log.error("%d credit answers not used by the model", len(credits))
        ok = False
    left = {qpn: len(items) for qpn, items in model.wqes.items() if items}
    if left:
        log.error("WQEs never finished: %s", left)
        ok = False

    hdr_req = [h for h in bench.hdr_log if h["opcode"] in REQUEST_OPCODES]
    hdr_rsp = [h for h in bench.hdr_log if h["opcode"] not in REQUEST_OPCODES]
    groups = dma_groups(bench.dma_log)
    dma_req = [g for g in groups if not g[0]["is_rsp"]]
    dma_rsp = [g for g in groups if g[0]["is_rsp"]]
    inline_seen = [(b["data"].to_bytes(32, "little"), b["last"]) for b in bench.inline_log]
    inline_seen = [(data[: len(want)], last) for (data, last), (want, _) in zip(inline_seen, model.inline)] + inline_seen[
        len(model.inline) :
    ]

    ok &= compare(log, "issue record", bench.issue_log, model.issue, issue_view)
    # check-ins of different QPs may pass each other, those of one QP may not
    for qpn in sorted(contexts):
        ok &= compare(log, f"QP {qpn} check-in", [c for c in bench.checkin_log if c["qpn"] == qpn],
                      [c for c in model.checkin if c["qpn"] == qpn])
        ok &= compare(log, f"QP {qpn} release or busy clear", [n for n in bench.note_log if n[1] == qpn],
                      [n for n in model.notes if n[1] == qpn], lambda item: {"note": item})
    if len(bench.checkin_log) != len(model.checkin) or len(bench.note_log) != len(model.notes):
        log.error("check-ins for QPs that were never granted")
        ok = False
    ok &= compare(log, "request header", hdr_req, model.hdr_req, hdr_view)
    ok &= compare(log, "response header", hdr_rsp, model.hdr_rsp, hdr_view)
    ok &= compare(log, "request DMA", dma_req, model.dma_req, lambda group: {"cmds": group})
    ok &= compare(log, "response DMA", dma_rsp, model.dma_rsp, lambda group: {"cmds": group})
    ok &= compare(log, "inline beat", inline_seen, model.inline, lambda item: {"beat": item})

    for group in dma_req + dma_rsp:
        for cmd in group:
            if not cmd["is_inline"] and not (0 < cmd["len"] <= 512 and cmd["addr"] % 512 + cmd["len"] <= 512):
                log.error("read of %d bytes at %#x crosses a 512-byte boundary", cmd["len"], cmd["addr"])
                ok = False
    ok &= check_read_gate(log, bench, model)

    packets = len(bench.hdr_log)
    log.info("%d cycles, %d grants, %d packets, %d reads", bench.cycle, len(bench.grant_log), packets, len(bench.dma_log))
    assert ok, "segmenter outputs differ from the model"


def check_read_gate(log, bench, model):
    """One gate pulse per Read request, before its busy clear and by its issue record's first offer."""
    ok = compare(log, "Read gate", bench.gate_log, model.read_requests, lambda qpn: {"qpn": qpn})
    read_offers = [cycle for cycle, rec in zip(bench.iss_offer_cycles, bench.issue_log)
                   if rec["kind"] != ISS_HOLD_ACK and rec["wqe_op"] == WQE_READ]
    for number, (gate, offer) in enumerate(zip(bench.gate_cycles, read_offers)):
        if gate > offer:
            log.error("Read gate %d at cycle %d, after its issue record at cycle %d", number, gate, offer)
            ok = False
    gates = {}
    for qpn, cycle in zip(bench.gate_log, bench.gate_cycles):
        gates.setdefault(qpn, []).append(cycle)
    notes = {}
    for (_, qpn), cycle in zip(bench.note_log, bench.note_cycles):
        notes.setdefault(qpn, []).append(cycle)
    flags = {}
    for (_, qpn), is_read in zip(model.notes, model.note_reads):
        flags.setdefault(qpn, []).append(is_read)
    for qpn, cycles in notes.items():
        read_notes = [cycle for cycle, is_read in zip(cycles, flags.get(qpn, [])) if is_read]
        for gate, note in zip(gates.get(qpn, []), read_notes):
            if gate >= note:
                log.error("QP %d: Read gate at cycle %d, not before its busy clear at cycle %d", qpn, gate, note)
                ok = False
    return ok


async def run_case(dut, seed, knobs, contexts, wqes, builds=(), holds=(), limit=200000):
    rng = random.Random(seed)
    number_ring(contexts, wqes)
    bench = Bench(dut, rng, knobs, contexts, wqes, builds, holds)
    await reset(dut, bench)
    finished = await bench.run(limit)
    assert finished, f"traffic did not finish within {limit} cycles"
    check(dut, bench, contexts, wqes, list(builds))
    return bench


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_send_write_forms(dut):
    """Send and Write in FIRST, MIDDLE, LAST and ONLY form at every MTU."""
    start_clock(dut)
    rng = random.Random(11)
    qpns = list(range(0, 1000, 50))
    contexts = make_contexts(rng, qpns, lambda qpn: 1 + (qpn // 50) % 5)
    wqes = {}
    for qpn in qpns:
        mtu = mtu_of(contexts[qpn].pmtu)
        items = []
        for length in (0, 1, 3, mtu - 1, mtu, mtu + 1, 2 * mtu + 7, 3 * mtu):
            opcode = rng.choice((WQE_SEND, WQE_WRITE))
            flags = FLAG_SOLICITED if rng.random() < 0.5 else 0
            items.append(sgl_wqe(rng, opcode, length, max_sges=4, flags=flags))
        rng.shuffle(items)
        wqes[qpn] = items
    knobs = Knobs(dma_ready=0.8, hdr_ready=0.9, iss_ready=0.9, qpc_latency=(2, 6))
    await run_case(dut, 12, knobs, contexts, wqes)


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_sge_offsets(dut):
    """SGEs at every byte offset of a 512-byte region, over 512 bytes long, up to 14 per WQE."""
    start_clock(dut)
    rng = random.Random(21)
    qpns = [3, 77, 500, 1023]
    contexts = make_contexts(rng, qpns, lambda qpn: 5 if qpn != 77 else 3)
    offsets = list(range(512))
    rng.shuffle(offsets)
    wqes = {qpn: [] for qpn in qpns}
    turn = 0
    while offsets:
        count = rng.randint(1, 14)
        chosen, offsets = offsets[:count], offsets[count:]
        lengths = [rng.randint(513, 1400) for _ in chosen]
        sges = []
        for offset, size in zip(chosen, lengths):
            page = rng.getrandbits(40) << 12
            # half of them start close to a 4 KB boundary so the read crosses it
            base = page | (0xE00 + offset if rng.random() < 0.5 else offset)
            sges.append(Sge(base, size, rng.getrandbits(32)))
        wqe = Wqe(opcode=rng.choice((WQE_SEND, WQE_WRITE)), length=sum(lengths), sges=sges,
                  remote_addr=rng.getrandbits(64), rkey=rng.getrandbits(32), slots=slots_for(16 * len(sges)))
        wqes[qpns[turn % len(qpns)]].append(wqe)
        turn += 1
    knobs = Knobs(dma_ready=0.7, beat_gap=0.2)
    await run_case(dut, 22, knobs, contexts, wqes)


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_inline(dut):
    """Inline Send and Write of every length from 0 to 224 bytes."""
    start_clock(dut)
    rng = random.Random(31)
    qpns = [1, 2, 9, 600]
    contexts = make_contexts(rng, qpns, lambda qpn: 1 + qpn % 5)
    wqes = {qpn: [] for qpn in qpns}
    for length in range(INLINE_MAX + 1):
        opcode = WQE_SEND if length % 3 else WQE_WRITE
        flags = FLAG_SOLICITED if length % 2 else 0
        wqes[qpns[length % len(qpns)]].append(inline_wqe(rng, opcode, length, flags))
    knobs = Knobs(inl_ready=0.6, dma_ready=0.8)
    await run_case(dut, 32, knobs, contexts, wqes)


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_inline_done_stall(dut):
    """Inline packets that end while the done queue is full, with the walk idle behind them."""
    start_clock(dut)
    rng = random.Random(141)
    qpns = [4, 5, 6]
    contexts = make_contexts(rng, qpns, lambda qpn: 1)
    wqes = {qpn: [inline_wqe(rng, WQE_SEND, rng.randint(1, 64)) for _ in range(30)] for qpn in qpns}
    knobs = Knobs(grant_gap=0.9, hdr_ready=0.1)
    await run_case(dut, 142, knobs, contexts, wqes)


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_read_split(dut):
    """Long Reads cut to the credits granted, including none at all."""
    start_clock(dut)
    rng = random.Random(41)
    qpns = [5, 6, 7, 8, 9]
    contexts = make_contexts(rng, qpns, lambda qpn: 1 + qpn % 5)
    wqes = {}
    for qpn in qpns:
        mtu = mtu_of(contexts[qpn].pmtu)
        lengths = [0, 1, mtu, mtu + 1, 17 * mtu + 3, 300 * mtu, rng.randint(1, 1 << 20)]
        wqes[qpn] = [read_wqe(rng, length) for length in lengths]
        wqes[qpn].insert(3, sgl_wqe(rng, WQE_WRITE, 2 * mtu + 1))
    knobs = Knobs(credit_policy="random", credit_delay=(1, 8))
    bench = await run_case(dut, 42, knobs, contexts, wqes)
    assert any(got < want for want, got in bench.credit_log), "no Read was cut by credits"
    assert any(kind == 1 for kind in (rec["kind"] for rec in bench.issue_log)), "no further Read request"


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_empty_requests(dut):
    """Read requests and zero-length Sends and Writes each send one empty DMA command in packet
    order among the reads and inline payload of their QP, while ACKs and empty Read responses
    send none."""
    start_clock(dut)
    rng = random.Random(56)
    qpns = [3, 4]
    contexts = make_contexts(rng, qpns, lambda qpn: 1)
    wqes = {}
    for qpn in qpns:
        wqes[qpn] = [sgl_wqe(rng, WQE_WRITE, 8 * 256), inline_wqe(rng, WQE_SEND, 64), read_wqe(rng, 600),
                     sgl_wqe(rng, WQE_SEND, 0), read_wqe(rng, 0), sgl_wqe(rng, WQE_WRITE, 0),
                     sgl_wqe(rng, WQE_SEND, 300)]
    builds = build_cmds(rng, qpns, 12, 600)
    builds[0]["is_read"], builds[0]["length"] = 1, 0
    knobs = Knobs(build_gap=0.5, dma_ready=0.6, hdr_ready=0.8)
    bench = await run_case(dut, 57, knobs, contexts, wqes, builds=builds)
    empty = [cmd for cmd in bench.dma_log if cmd["is_inline"] and cmd["pay_len"] == 0]
    assert len(empty) >= 2 * 4 and not any(cmd["is_rsp"] for cmd in empty)


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_responses(dut):
    """ACK and Read response builds interleaved with requester traffic."""
    start_clock(dut)
    rng = random.Random(51)
    qpns = [10, 20, 30, 40]
    contexts = make_contexts(rng, qpns, lambda qpn: 1 + (qpn // 10) % 5)
    wqes = {qpn: [sgl_wqe(rng, WQE_WRITE, rng.randint(0, 3 * mtu_of(contexts[qpn].pmtu))) for _ in range(12)]
            for qpn in qpns}
    builds = build_cmds(rng, qpns, 120, 5000)
    builds[3]["is_read"], builds[3]["length"] = 1, 0
    knobs = Knobs(build_gap=0.3, dma_ready=0.8, hdr_ready=0.8)
    bench = await run_case(dut, 52, knobs, contexts, wqes, builds=builds)
    assert max(f for f in [bench.fired["rsp_free"]]) == 64, "response queue not empty at the end"


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_psn_wrap(dut):
    """Messages and Reads that run across PSN 2^24, with the AckReq rule on every packet."""
    start_clock(dut)
    rng = random.Random(61)
    qpns = [100, 101, 102]
    contexts = make_contexts(rng, qpns, lambda qpn: 1, psn_of=lambda qpn: PSN_MOD - 1 - (qpn - 100) * 3)
    wqes = {
        100: [sgl_wqe(rng, WQE_SEND, 7 * 256 + 5), sgl_wqe(rng, WQE_WRITE, 3 * 256)],
        101: [read_wqe(rng, 9 * 256), sgl_wqe(rng, WQE_SEND, 6 * 256)],
        102: [sgl_wqe(rng, WQE_WRITE, 11 * 256 - 1), read_wqe(rng, 5 * 256 + 1)],
    }
    knobs = Knobs(credit_policy="random")
    bench = await run_case(dut, 62, knobs, contexts, wqes)
    assert any(h["psn"] < 8 for h in bench.hdr_log) and any(h["psn"] > PSN_MOD - 8 for h in bench.hdr_log)


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_ackreq_interval(dut):
    """AckReq inside long messages at intervals of 32 and 4,096 PSNs, across the PSN wrap."""
    start_clock(dut)
    for bits, seed in ((5, 151), (12, 153)):
        rng = random.Random(seed)
        qpns = [20, 21, 22]
        span = 1 << bits
        contexts = make_contexts(rng, qpns, lambda qpn: 1,
                                 psn_of=lambda qpn: (PSN_MOD - span * (qpn - 19) - 7) % PSN_MOD)
        wqes = {}
        for qpn in qpns:
            wqes[qpn] = [sgl_wqe(rng, rng.choice((WQE_SEND, WQE_WRITE)), rng.randint(40, 80) * 256 + 3,
                                 max_sges=6) for _ in range(2)]
            wqes[qpn].insert(1, read_wqe(rng, 9 * 256))
        if bits == 12:
            # the 4,096 interval needs a message that runs past a multiple of 4,096 PSNs
            for qpn in qpns:
                contexts[qpn].psn = (rng.getrandbits(12) << 12 | 0xFF0) % PSN_MOD
        knobs = Knobs(ackreq_bits=bits, dma_ready=0.9)
        bench = await run_case(dut, seed + 1, knobs, contexts, wqes)
        inside = [h for h in bench.hdr_log if h["opcode"] in INSIDE_OPCODES and h["ackreq"]]
        dut._log.info("interval of %d PSNs: %d AckReq flags inside messages", span, len(inside))
        assert inside, "no AckReq inside a message"
        assert all(h["psn"] % span == span - 1 for h in inside), "AckReq inside a message off the interval"


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_rewind_positions(dut):
    """Send states in the middle of a message, as a rewind leaves them, with empty and short SGEs."""
    start_clock(dut)
    rng = random.Random(71)
    qpns = list(range(40, 52))
    contexts = make_contexts(rng, qpns, lambda qpn: 1 + qpn % 3)
    wqes = {}
    for qpn in qpns:
        mtu = mtu_of(contexts[qpn].pmtu)
        first = sgl_wqe(rng, WQE_WRITE, rng.randint(3 * mtu, 8 * mtu), max_sges=14, zero_rate=0.3)
        packets = ceil_div(first.length, mtu)
        resume = rng.randint(1, packets - 1)
        contexts[qpn].msg_ofs = resume * mtu
        contexts[qpn].sge_idx = 0
        contexts[qpn].sge_ofs = resume * mtu
        contexts[qpn].psn = (contexts[qpn].psn + resume) % PSN_MOD
        wqes[qpn] = [first, sgl_wqe(rng, WQE_SEND, rng.randint(0, 2 * mtu), max_sges=6, zero_rate=0.3)]
    knobs = Knobs(dma_ready=0.9)
    await run_case(dut, 72, knobs, contexts, wqes)


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_hold_ack_order(dut):
    """Hold acknowledgements leave in grant order behind the records of earlier packets."""
    start_clock(dut)
    rng = random.Random(81)
    qpns = [200, 201, 202, 203, 204, 205]
    contexts = make_contexts(rng, qpns, lambda qpn: 2)
    wqes = {qpn: [sgl_wqe(rng, rng.choice((WQE_SEND, WQE_WRITE)), rng.randint(0, 1500)) for _ in range(10)]
            for qpn in qpns}
    holds = [rng.choice(qpns) for _ in range(40)]
    knobs = Knobs(hold_rate=0.3, iss_ready=0.5)
    bench = await run_case(dut, 82, knobs, contexts, wqes, holds=holds)
    assert sum(1 for kind, _ in bench.grant_log if kind == GNT_HOLD_ACK) == len(holds)


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_random_backpressure(dut):
    """Mixed traffic with random stalls on every port and random context latency."""
    start_clock(dut)
    rng = random.Random(91)
    qpns = rng.sample(range(1024), 24)
    contexts = make_contexts(rng, qpns, lambda qpn: rng.randint(0, 7))
    wqes = {}
    for qpn in qpns:
        mtu = mtu_of(contexts[qpn].pmtu)
        items = []
        for _ in range(rng.randint(3, 8)):
            pick = rng.random()
            if pick < 0.4:
                items.append(sgl_wqe(rng, rng.choice((WQE_SEND, WQE_WRITE)), rng.randint(0, 4 * mtu), max_sges=14,
                                     zero_rate=0.1))
            elif pick < 0.6:
                items.append(inline_wqe(rng, rng.choice((WQE_SEND, WQE_WRITE)), rng.randint(0, INLINE_MAX)))
            elif pick < 0.8:
                items.append(read_wqe(rng, rng.randint(0, 40 * mtu)))
            else:
                wqe = sgl_wqe(rng, 7, rng.randint(0, 2 * mtu))
                items.append(wqe)
        wqes[qpn] = items
    builds = build_cmds(rng, qpns, 60, 9000)
    knobs = Knobs(
        grant_gap=0.3,
        qpc_ready=0.6,
        qpc_latency=(1, 9),
        ci_ready=0.6,
        head_ready=0.6,
        beat_gap=0.3,
        release_ready=0.5,
        release_delay=(1, 6),
        credit_delay=(1, 12),
        credit_policy="random",
        build_gap=0.5,
        dma_ready=0.5,
        inl_ready=0.5,
        hdr_ready=0.5,
        iss_ready=0.5,
        hold_rate=0.1,
    )
    holds = [rng.choice(qpns) for _ in range(20)]
    await run_case(dut, 92, knobs, contexts, wqes, builds=builds, holds=holds)


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_issue_rate(dut):
    """One-slot WQEs from different QPs enter every two cycles, and one QP's 4 KB Writes are not held back."""
    start_clock(dut)
    rng = random.Random(101)
    qpns = list(range(64, 96))
    contexts = make_contexts(rng, qpns, lambda qpn: 5)
    wqes = {qpn: [sgl_wqe(rng, WQE_SEND, 64, max_sges=2) for _ in range(8)] for qpn in qpns}
    knobs = Knobs(qpc_latency=(5, 5), release_delay=(2, 2))
    bench = await run_case(dut, 102, knobs, contexts, wqes)
    cycles = bench.grant_cycles
    window = cycles[len(cycles) // 4 : 3 * len(cycles) // 4]
    rate = (len(window) - 1) / (window[-1] - window[0])
    dut._log.info("steady grant rate %.3f per cycle over %d grants", rate, len(window))
    assert rate >= 0.5, f"grant rate {rate:.3f} below one every two cycles"

    contexts = make_contexts(rng, [7], lambda qpn: 5)
    wqes = {7: [sgl_wqe(rng, WQE_WRITE, 16 * 4096, max_sges=3) for _ in range(3)]}
    bench = await run_case(dut, 103, knobs, contexts, wqes)
    cycles = bench.grant_cycles
    gaps = [b - a for a, b in zip(cycles, cycles[1:])]
    dut._log.info("one QP, 4 KB packets: %d to %d cycles between grants", min(gaps), max(gaps))
    assert max(gaps) < 128, "a 4 KB packet takes longer to issue than to send"

    contexts = make_contexts(rng, [8], lambda qpn: 5)
    wqes = {8: [sgl_wqe(rng, WQE_SEND, 64, max_sges=1) for _ in range(12)]}
    bench = await run_case(dut, 104, knobs, contexts, wqes)
    loop = [note - grant for grant, note in zip(bench.grant_cycles, bench.note_cycles)]
    dut._log.info("one QP, 64-byte Sends: grant to release %d to %d cycles", min(loop), max(loop))
    assert max(loop) <= knobs.qpc_latency[1] + 6, "check-in of a one-packet message is late"


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_reset_mid_traffic(dut):
    """Reset in mid-traffic refuses every input, leaves the unit idle, and the first grant after it is served."""
    rng = random.Random(111)
    qpns = [300, 301, 302, 303]
    contexts = make_contexts(rng, qpns, lambda qpn: 2)
    wqes = {qpn: [sgl_wqe(rng, WQE_SEND, rng.randint(0, 2000)) for _ in range(20)] for qpn in qpns}
    number_ring(contexts, wqes)
    bench = Bench(dut, rng, Knobs(dma_ready=0.7), contexts, wqes, build_cmds(rng, qpns, 10, 3000))
    start_clock(dut)
    await reset(dut, bench)
    for _ in range(300):
        await bench.step()

    # the units around it are in reset too, so only inputs with a ready are offered
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    bench.idle_inputs()
    for _ in range(6):
        await FallingEdge(dut.clk)
        dut.grant_valid.value = 1
        dut.build_valid.value = 1
        dut.wqe_valid.value = 0
        await ReadOnly()
        assert not get(dut.grant_ready) and not get(dut.build_ready) and not get(dut.wqe_ready)
        for name in ("qpc_co_valid", "head_req_valid", "dma_cmd_valid", "inl_valid", "hdr_valid", "iss_valid",
                     "qpc_ci_valid", "release_valid", "checkin_valid", "cred_req_valid", "read_gate_valid",
                     "active"):
            assert not get(getattr(dut, name)), f"{name} high in reset"
        assert get(dut.rsp_free) == 64

    # a new set of QPs, the grant already waiting as reset ends
    contexts = make_contexts(rng, [400, 401], lambda qpn: 3)
    wqes = {qpn: [sgl_wqe(rng, WQE_WRITE, rng.randint(0, 3000)) for _ in range(6)] for qpn in (400, 401)}
    number_ring(contexts, wqes)
    builds = build_cmds(rng, [400, 401], 8, 2000)
    fresh = Bench(dut, rng, Knobs(), contexts, wqes, builds)
    await FallingEdge(dut.clk)
    fresh.idle_inputs()
    fresh.drive()
    dut.rst_n.value = 1
    await ReadOnly()
    fresh.sample()
    assert not fresh.fired["grant"], "grant taken in the cycle reset ends"
    assert await fresh.run(100000), "traffic after reset did not finish"
    check(dut, fresh, contexts, wqes, builds)


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_response_queue_full(dut):
    """Build commands fill all 64 entries, the input stalls, and RSP_FREE counts back to 64."""
    start_clock(dut)
    rng = random.Random(121)
    qpns = [12, 13]
    contexts = make_contexts(rng, qpns, lambda qpn: 1)
    wqes = {qpn: [sgl_wqe(rng, WQE_SEND, rng.randint(0, 600)) for _ in range(4)] for qpn in qpns}
    number_ring(contexts, wqes)
    builds = build_cmds(rng, qpns, 150, 3000)
    bench = Bench(dut, rng, Knobs(hdr_ready=0.05), contexts, wqes, builds)
    await reset(dut, bench)
    lowest = 64
    stalled = 0
    while not bench.quiet() or bench.fired.get("active", 1):
        await bench.step()
        lowest = min(lowest, bench.fired["rsp_free"])
        stalled += int(get(dut.build_valid) and not get(dut.build_ready))
        if bench.cycle > 100000:
            break
        if bench.cycle > 2000:
            bench.k.hdr_ready = 1.0
    for _ in range(20):
        await bench.step()
    await FallingEdge(dut.clk)
    dut._log.info("lowest RSP_FREE %d, %d cycles with the input stalled", lowest, stalled)
    assert lowest == 0 and stalled > 0, "the response queue never filled"
    assert bench.fired["rsp_free"] == 64
    check(dut, bench, contexts, wqes, builds)


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_response_turns(dut):
    """With grants and build commands both waiting, they take turns, and commands go out in order."""
    start_clock(dut)
    rng = random.Random(131)
    qpns = list(range(500, 516))
    contexts = make_contexts(rng, qpns, lambda qpn: 1 + qpn % 5)
    wqes = {qpn: [sgl_wqe(rng, WQE_SEND, rng.randint(0, 512), max_sges=2) for _ in range(12)] for qpn in qpns}
    number_ring(contexts, wqes)
    builds = build_cmds(rng, qpns, 160, 256)
    for cmd in builds[::8]:
        cmd["is_read"], cmd["length"] = 1, rng.randint(257, 6000)
    bench = Bench(dut, rng, Knobs(qpc_latency=(2, 2)), contexts, wqes, builds)
    await reset(dut, bench)

    # The side that went last must give way whenever both could go. Reset leaves the first turn
    # to the grant.
    front = dut.u_front
    last = "response"
    contested = {"grant": 0, "response": 0}
    reads = []
    idle = 0
    while bench.cycle < 100000 and idle < 20:
        await bench.step()
        granted = bench.fired["grant"]
        answered = get(front.rsp_go)
        if get(front.rsp_can) and get(front.gnt_can) and get(dut.grant_valid):
            due = "grant" if last == "response" else "response"
            went = "grant" if granted else ("response" if answered else "none")
            if went != due:
                bench.error(f"{went} went where the {due} was due")
            contested[due] += 1
        if answered:
            last = "response"
        elif granted:
            last = "grant"
        request = bench.fired["qpc_co"]
        if request is not None and QPC_REQ.unpack(request)["op"] == QPC_READ:
            reads.append(QPC_REQ.unpack(request)["qpn"])
        idle = idle + 1 if bench.quiet() and not bench.fired["active"] else 0
    await FallingEdge(dut.clk)

    # one context read per response packet, in the order of the commands
    expected = []
    for cmd in builds:
        mtu = mtu_of(contexts[cmd["qpn"]].pmtu)
        count = max(1, ceil_div(cmd["length"], mtu)) if cmd["is_read"] else 1
        expected += [cmd["qpn"]] * count
    dut._log.info("%d contested cycles (%d grant turns, %d response turns), %d response packets",
                  sum(contested.values()), contested["grant"], contested["response"], len(reads))
    assert min(contested.values()) >= 50, "grants and responses seldom waited together"
    assert reads == expected, "response packets out of command order"
    check(dut, bench, contexts, wqes, builds)


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_inline_latency(dut):
    """Cycles from the grant of a 64-byte inline Send to its header, DMA command and inline beats."""
    start_clock(dut)
    rng = random.Random(131)
    contexts = make_contexts(rng, [33], lambda qpn: 5)
    wqes = {33: [inline_wqe(rng, WQE_SEND, 64)]}
    number_ring(contexts, wqes)
    bench = Bench(dut, rng, Knobs(qpc_latency=(3, 3)), contexts, wqes)
    await reset(dut, bench)
    seen = {}
    while len(seen) < 3 and bench.cycle < 200:
        await bench.step()
        for name in ("hdr", "dma", "inl"):
            if bench.fired[name] is not None and name not in seen:
                seen[name] = bench.cycle - bench.grant_cycles[0]
    assert await bench.run(1000)
    dut._log.info("grant to DMA command %d, inline beat %d, header %d cycles", seen["dma"], seen["inl"], seen["hdr"])
    assert max(seen.values()) <= 16, "inline Send takes too long through the segmenter"
    check(dut, bench, contexts, wqes, [])


# -----------------------------------------------------------------------------
# Replay and Read limit gate
# -----------------------------------------------------------------------------


def start_replay(contexts, qpn, ahead):
    """Send state as a rewind leaves it, with the horizon the given PSNs ahead."""
    contexts[qpn].replay = 1
    contexts[qpn].horizon = (contexts[qpn].psn + ahead) % PSN_MOD


def resume_inside(rng, contexts, qpn, wqe):
    """Start the QP inside its first message, at a packet boundary."""
    mtu = mtu_of(contexts[qpn].pmtu)
    packets = max(1, ceil_div(wqe.length, mtu))
    resume = rng.randint(1, packets - 1) if packets > 1 else 0
    contexts[qpn].msg_ofs = resume * mtu
    contexts[qpn].sge_ofs = resume * mtu if wqe.opcode != WQE_READ else 0
    return resume


def replay_records(bench):
    return [rec for rec in bench.issue_log if rec["kind"] == ISS_REPLAY]


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_replay_send_write(dut):
    """Every Send and Write packet gets a record, in a replay or not, messages run across the horizon, and the
    flag clears."""
    start_clock(dut)
    rng = random.Random(161)
    qpns = list(range(500, 510))
    contexts = make_contexts(rng, qpns, lambda qpn: 1 + qpn % 3)
    wqes = {}
    for qpn in qpns:
        mtu = mtu_of(contexts[qpn].pmtu)
        first = sgl_wqe(rng, rng.choice((WQE_SEND, WQE_WRITE)), rng.randint(3 * mtu, 7 * mtu), max_sges=6,
                        zero_rate=0.2)
        items = [first]
        for _ in range(4):
            pick = rng.random()
            if pick < 0.5:
                items.append(sgl_wqe(rng, rng.choice((WQE_SEND, WQE_WRITE)), rng.randint(0, 4 * mtu)))
            elif pick < 0.8:
                items.append(inline_wqe(rng, rng.choice((WQE_SEND, WQE_WRITE)), rng.randint(0, INLINE_MAX)))
            else:
                items.append(sgl_wqe(rng, WQE_SEND, 0))
        wqes[qpn] = items
        if qpn % 2:
            resume = resume_inside(rng, contexts, qpn, first)
            contexts[qpn].psn = (contexts[qpn].psn + resume) % PSN_MOD
        start_replay(contexts, qpn, rng.randint(1, 8))
    # horizon at the PSN itself, and a horizon ahead with no replay running
    contexts[508].horizon = contexts[508].psn
    contexts[509].replay = 0
    knobs = Knobs(iss_ready=0.6, dma_ready=0.8, ci_ready=0.7, hdr_ready=0.8)
    bench = await run_case(dut, 162, knobs, contexts, wqes)

    replays = replay_records(bench)
    dut._log.info("%d replay records, %d packets", len(replays), len(bench.hdr_log))
    assert replays, "no replay record"
    assert all(rec["first_psn"] == rec["last_psn"] for rec in replays)
    assert any(rec["qpn"] in (508, 509) for rec in replays), "no live record outside a replay"
    # one record per request packet, at its PSN, in a replay or not
    for qpn in qpns:
        packets = [h["psn"] for h in bench.hdr_log if h["qpn"] == qpn and h["opcode"] in REQUEST_OPCODES]
        records = [rec["first_psn"] for rec in bench.issue_log
                   if rec["qpn"] == qpn and rec["kind"] in (ISS_MESSAGE, ISS_REPLAY)]
        assert packets == records, f"QP {qpn}: packets at {packets}, records at {records}"
    cleared = 0
    for qpn in qpns:
        states = [c for c in bench.checkin_log if c["qpn"] == qpn]
        ahead = contexts[qpn].replay and before_horizon(states[-1]["psn"], contexts[qpn].horizon)
        assert states[-1]["replay"] == int(ahead), f"QP {qpn} replay flag wrong at the end"
        assert all(c["horizon"] == contexts[qpn].horizon for c in states), f"QP {qpn} horizon changed"
        cleared += int(contexts[qpn].replay and not ahead)
    assert cleared >= 6, "too few replays reached their horizon"
    # a message that starts before the horizon and ends past it
    assert any(rec["kind"] == ISS_MESSAGE and rec["qpn"] in qpns[:8]
               and (contexts[rec["qpn"]].horizon - rec["last_psn"]) % PSN_MOD > PSN_MOD // 2
               for rec in bench.issue_log), "no message across the horizon"


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_replay_reads(dut):
    """Read requests before the horizon ask for one response each, later ones for all credits."""
    start_clock(dut)
    rng = random.Random(171)
    qpns = [600, 601, 602, 603, 604, 605]
    contexts = make_contexts(rng, qpns, lambda qpn: 1 + qpn % 5)
    wqes = {}
    for qpn in qpns:
        mtu = mtu_of(contexts[qpn].pmtu)
        first = read_wqe(rng, rng.randint(6 * mtu, 20 * mtu))
        wqes[qpn] = [first, read_wqe(rng, rng.randint(1, 5 * mtu)), sgl_wqe(rng, WQE_WRITE, 2 * mtu + 3),
                     read_wqe(rng, rng.randint(3 * mtu, 9 * mtu)), read_wqe(rng, 0)]
        # rewound into the response range of the first Read
        resume = resume_inside(rng, contexts, qpn, first)
        contexts[qpn].psn = (contexts[qpn].psn + resume) % PSN_MOD
        start_replay(contexts, qpn, rng.randint(2, 16))
    knobs = Knobs(credit_policy="all", credit_delay=(1, 4), iss_ready=0.7, ci_ready=0.7)
    bench = await run_case(dut, 172, knobs, contexts, wqes)

    requests = [h for h in bench.hdr_log if h["opcode"] == OP["READ_REQUEST"]]
    replays = [rec for rec in replay_records(bench) if rec["wqe_op"] == WQE_READ]
    dut._log.info("%d Read requests, %d replayed, %d credit requests", len(requests), len(replays),
                  len(bench.credit_log))
    assert replays and all(rec["first_psn"] == rec["last_psn"] for rec in replays)
    for h in requests:
        ctx = contexts[h["qpn"]]
        if 1 <= (ctx.horizon - h["psn"]) % PSN_MOD < PSN_MOD // 2:
            assert h["reth_len"] <= mtu_of(ctx.pmtu), f"replayed request of {h['reth_len']} bytes"
    assert any(got > 1 for _, got in bench.credit_log), "no Read past the horizon took several responses"
    assert len(bench.gate_log) == len(requests)


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_replay_psn_wrap(dut):
    """A replay across PSN 2^24, and horizons at the edges of the 2^23 window."""
    start_clock(dut)
    rng = random.Random(181)
    qpns = [700, 701, 702, 703, 704]
    contexts = make_contexts(rng, qpns, lambda qpn: 1,
                             psn_of=lambda qpn: (PSN_MOD - 2 - 3 * (qpn - 700)) % PSN_MOD)
    wqes = {
        700: [sgl_wqe(rng, WQE_SEND, 9 * 256 + 1), read_wqe(rng, 4 * 256), sgl_wqe(rng, WQE_WRITE, 3 * 256)],
        701: [read_wqe(rng, 12 * 256), sgl_wqe(rng, WQE_WRITE, 5 * 256)],
        702: [sgl_wqe(rng, WQE_WRITE, 6 * 256), read_wqe(rng, 7 * 256)],
        703: [sgl_wqe(rng, WQE_SEND, 4 * 256), read_wqe(rng, 3 * 256 + 9)],
        704: [sgl_wqe(rng, WQE_SEND, 4 * 256), read_wqe(rng, 3 * 256 + 9)],
    }
    start_replay(contexts, 700, 6)
    start_replay(contexts, 701, 9)
    start_replay(contexts, 702, 2)
    # furthest horizon still ahead, and the nearest one already behind
    start_replay(contexts, 703, (PSN_MOD >> 1) - 1)
    start_replay(contexts, 704, (PSN_MOD >> 1) + 1)
    knobs = Knobs(credit_policy="all")
    bench = await run_case(dut, 182, knobs, contexts, wqes)

    replays = replay_records(bench)
    wrapped = [rec for rec in bench.issue_log if rec["qpn"] in (700, 701, 702) and rec["first_psn"] < 8]
    assert wrapped, "no record after the PSN wrap"
    assert any(rec["first_psn"] > PSN_MOD - 8 for rec in replays)
    # every later Send packet brings a live record, so only the Read requests show the horizon
    read_replays = [rec for rec in replays if rec["wqe_op"] == WQE_READ]
    assert any(rec["qpn"] == 703 for rec in read_replays), "horizon 2^23 - 1 ahead not replayed"
    assert not any(rec["qpn"] == 704 for rec in read_replays), "horizon 2^23 + 1 ahead replayed"
    for qpn in (700, 701, 702, 704):
        assert [c for c in bench.checkin_log if c["qpn"] == qpn][-1]["replay"] == 0
    assert [c for c in bench.checkin_log if c["qpn"] == 703][-1]["replay"] == 1


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_read_gate_order(dut):
    """Read gate pulses for Read requests only, ahead of the busy clear and the issue record."""
    start_clock(dut)
    rng = random.Random(191)
    qpns = rng.sample(range(1024), 16)
    contexts = make_contexts(rng, qpns, lambda qpn: rng.randint(1, 5))
    wqes = {}
    for qpn in qpns:
        mtu = mtu_of(contexts[qpn].pmtu)
        items = []
        for _ in range(rng.randint(4, 8)):
            pick = rng.random()
            if pick < 0.45:
                items.append(read_wqe(rng, rng.randint(0, 12 * mtu)))
            elif pick < 0.75:
                items.append(sgl_wqe(rng, rng.choice((WQE_SEND, WQE_WRITE)), rng.randint(0, 3 * mtu)))
            else:
                items.append(inline_wqe(rng, rng.choice((WQE_SEND, WQE_WRITE)), rng.randint(0, 128)))
        wqes[qpn] = items
        if rng.random() < 0.4:
            start_replay(contexts, qpn, rng.randint(1, 10))
    builds = build_cmds(rng, qpns, 30, 4000)
    holds = [rng.choice(qpns) for _ in range(10)]
    knobs = Knobs(
        grant_gap=0.2,
        qpc_latency=(1, 7),
        ci_ready=0.5,
        release_ready=0.5,
        release_delay=(1, 4),
        credit_policy="random",
        credit_delay=(1, 6),
        iss_ready=0.3,
        hdr_ready=0.7,
        dma_ready=0.7,
        hold_rate=0.1,
    )
    bench = await run_case(dut, 192, knobs, contexts, wqes, builds=builds, holds=holds)
    requests = sum(1 for h in bench.hdr_log if h["opcode"] == OP["READ_REQUEST"])
    dut._log.info("%d Read gate pulses for %d Read requests in %d packets", len(bench.gate_log), requests,
                  len(bench.hdr_log))
    assert requests and len(bench.gate_log) == requests
