# =============================================================================
# test_rtx_turns.py : job turns and read errors across context writes
# =============================================================================

import cocotb

from test_rtx import (
    CST_LOCAL_ACCESS,
    FLUSH_ERROR,
    QPS_RESET,
    SYN_NAK_SEQ,
    WQE_SEND,
    Bench,
    Requester,
    psn_add,
    set_live_psn,
)

async def pending_error_then(bench, struck, command, acknowledged=False):
    """A read error of the struck QP waits behind another QP's held rewind while the command runs."""
    blocker = Requester(bench, 40, 1, 7000)
    blocker.configure()
    struck.configure()
    await bench.run(5)
    blocker.message(WQE_SEND, 1)
    blocker.message(WQE_SEND, 1)
    struck.message(WQE_SEND, 1)
    await bench.run(30)
    if acknowledged:
        bench.ack.queue.append({"qpn": struck.qpn, "psn": psn_add(struck.psn, -1)})
        await bench.run(40)
    set_live_psn(bench, blocker.qpn, blocker.psn)
    set_live_psn(bench, struck.qpn, struck.psn)

    # the blocker's hold keeps the unit busy while the report waits
    bench.hold_delay = (300, 300)
    bench.ack.queue.append({"qpn": blocker.qpn, "psn": psn_add(blocker.start, 1),
                            "syndrome": SYN_NAK_SEQ})
    await bench.run(20)
    assert int(bench.dut.u_select.hold_busy.value), "blocker not held"
    first_idx = struck.wqe_idx - 1
    bench.rd_err.queue.append({"qpn": struck.qpn, "wqe_idx": first_idx})
    await bench.run(10)

    await command()
    settled = await bench.run(3000, stop=lambda: not bench.cfg.busy() and not bench.accepted["cfg"])
    assert settled, "QP commands not applied"
    bench.hold_delay = (4, 8)
    await bench.run(300, stop=lambda: not bench.held)
    moved = [e for e in bench.err_events if e[0] == struck.qpn]
    assert not moved, f"QP {struck.qpn} moved to error for the report its command discarded: {moved}"

    # the QP sends again and a packet of its new WQE fails
    struck.message(WQE_SEND, 1)
    second_idx = struck.wqe_idx - 1
    second_psn = psn_add(struck.psn, -1)
    await bench.run(30)
    set_live_psn(bench, struck.qpn, struck.psn)
    bench.rd_err.queue.append({"qpn": struck.qpn, "wqe_idx": second_idx})
    await bench.drain(3000)
    moved = [e for e in bench.err_events if e[0] == struck.qpn]
    assert moved == [(struck.qpn, CST_LOCAL_ACCESS, second_psn)], f"error moves {moved}"
    flushes = [f for f in bench.flushes if f[0] == struck.qpn and f[2] == FLUSH_ERROR]
    assert flushes == [(struck.qpn, second_idx, FLUSH_ERROR)], f"error flushes {flushes}"
    assert bench.err_events == bench.model.errors
    return first_idx, second_idx


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_read_error_after_reset_and_write(dut):
    """A read error waits while its QP is reset and written again, then a new WQE fails.
    The reset drops the first report, so the error move names the new WQE."""
    bench = Bench(dut, 73)
    await bench.start()
    struck = Requester(bench, 41, 2, 8000)

    async def reset_and_write():
        struck.modify(QPS_RESET)
        await bench.run(40, stop=lambda: not bench.cfg.busy())
        struck.psn = 9000
        struck.start = 9000
        struck.ring_start = struck.wqe_idx
        struck.configure()

    await pending_error_then(bench, struck, reset_and_write)


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_read_error_after_write(dut):
    """A read error of a QP with nothing tracked waits while the QP is written again, then a
    new WQE fails. The write drops the first report, so the error move names the new WQE."""
    bench = Bench(dut, 74)
    await bench.start()
    struck = Requester(bench, 42, 3, 8100)

    async def write():
        struck.psn = 9100
        struck.start = 9100
        struck.ring_start = struck.wqe_idx
        struck.configure()

    await pending_error_then(bench, struck, write, acknowledged=True)
    assert bench.got.get(struck.qpn, 0) == 2
