# =============================================================================
# test_rtx_empty.py : recoveries and moves of QPs with emptied lists
# =============================================================================

import random

import cocotb
from cocotb.triggers import RisingEdge

from test_rtx import (
    ISS_MESSAGE,
    ISS_REPLAY,
    QPC_WRITE,
    QPS_ERROR,
    QPS_RESET,
    SEND_PSN,
    SEND_WQE,
    SYN_NAK_SEQ,
    SYN_RNR,
    TMR_ACK,
    TMR_RNR,
    WQE_SEND,
    WQE_WRITE,
    Bench,
    Message,
    Requester,
    TrackingModel,
    check_all_completed,
    field_get,
    probe,
    psn_add,
    unpack,
)

QPC_REQ_PARTS = [("part", 2), ("op", 2), ("qpn", 10), ("wdata", 512)]
QPC_PART_ALL = 0
QPC_PART_SEND = 1
LOWER_HALF = (1 << 256) - 1
POOL_ENTRIES = 5120
POOL_WIDTH = 70
LINK_WIDTH = 13


class EmptyListModel(TrackingModel):
    """Tracking model in which a rewind may find nothing tracked.

    With an empty list the rewind PSN is the live PSN, and the send state stays at
    the live position of the QP context.
    """

    def recover(self, event, context, live_psn, wqe_of_ctx, pmtu, posted):
        self.live_wqe = wqe_of_ctx
        return super().recover(event, context, live_psn, wqe_of_ctx, pmtu, posted)

    def rewind(self, qp, live_psn, pmtu, start_replay=False, wqe_of_ctx=0):
        if not qp.messages:
            assert qp.una == live_psn, f"QP {qp.qpn}: empty list at {qp.una}, live PSN {live_psn}"
            # a stand-in head at the live position, which the rewind gives back at once
            qp.messages.append(Message(self.live_wqe, WQE_SEND, 1, qp.una, qp.una, 1))
            self.in_use += 1
        return super().rewind(qp, live_psn, pmtu, start_replay, wqe_of_ctx)


class PartBench(Bench):
    """Bench that also records which half of the QP context each write names."""

    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.model = EmptyListModel()
        self.parts = []             # (qpn, part, old word, new word) of every context write

    def sample(self):
        dut = self.dut
        if int(dut.qpc_req_valid.value) and int(dut.qpc_req_ready.value):
            request = unpack(QPC_REQ_PARTS, int(dut.qpc_req.value))
            if request["op"] == QPC_WRITE:
                old = self.contexts.get(request["qpn"], 0)
                self.parts.append((request["qpn"], request["part"], old, request["wdata"]))
        return super().sample()


def check_parts(bench):
    """A rewind writes the send half and leaves the lower half, an error or reset move writes both."""
    for qpn, part, old, new in bench.parts:
        state = new & 0x7
        if part == QPC_PART_ALL:
            assert state in (QPS_ERROR, QPS_RESET), f"QP {qpn}: whole word written in state {state}"
        else:
            assert part == QPC_PART_SEND, f"QP {qpn}: rewind names part {part}"
            assert new & LOWER_HALF == old & LOWER_HALF, f"QP {qpn}: rewind changes the lower half"


async def wait_rewind(bench, count, limit=600):
    done = await bench.run(limit, stop=lambda: len(bench.rewinds) >= count)
    assert done, f"recovery not finished: rewinds {bench.rewinds}, expected {bench.expected}"
    return bench.rewinds[-1][1]


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_rewind_of_emptied_list(dut):
    """During a replay a NAK is checked while cut back to the live PSN, and the live PSN reaches
    the NAK's PSN before its recovery. Its walk then retires the whole list, and the rewind finds
    nothing tracked at the live PSN, so the send state stays at the live WQE."""
    bench = PartBench(dut, 81)
    await bench.start()
    syndromes = (SYN_NAK_SEQ, SYN_RNR | 3)
    requesters = [Requester(bench, 40 + index, 6 + index, 1000 * index) for index in range(2)]
    for requester in requesters:
        requester.configure()
    await bench.run(5)

    for requester, syndrome in zip(requesters, syndromes):
        qpn = requester.qpn
        base = requester.psn
        slots = []
        for op, packets in ((WQE_SEND, 2), (WQE_WRITE, 3)):
            requester.message(op, packets)
            slots.append(bench.iss.queue[-1]["slots"])
        await bench.drain(400)

        # a timeout rewinds to the Send at a message boundary and replays up to base + 5
        bench.fire(qpn, TMR_ACK)
        await wait_rewind(bench, len(bench.rewinds) + 1)
        outcome = bench.outcomes[-1]
        assert outcome.kind == "rewind" and outcome.psn == base and outcome.horizon == base + 5
        await bench.drain(400)

        # the Send goes out again, first packet only so far
        bench.iss.queue.append(
            {"kind": ISS_MESSAGE, "qpn": qpn, "wqe_idx": 0, "slots": slots[0], "wqe_op": WQE_SEND,
             "first_psn": base, "last_psn": base + 1, "done": 1})
        await bench.drain(400)
        assert bench.model.qps[qpn].live == base + 1

        # a NAK at base + 2 passes its check cut back to base + 1, then the Send's
        # second packet moves the live PSN to the NAK's PSN before the recovery
        bench.hold_delay = (30, 30)
        rewinds = len(bench.rewinds)
        bench.ack.queue.append({"qpn": qpn, "psn": base + 2, "syndrome": syndrome})
        held = await bench.run(200, stop=lambda: qpn in bench.held)
        assert held, f"NAK of QP {qpn} took no hold"
        bench.iss.queue.append(
            {"kind": ISS_REPLAY, "qpn": qpn, "wqe_idx": 0, "slots": slots[0], "wqe_op": WQE_SEND,
             "first_psn": base + 1, "last_psn": base + 1, "done": 1})
        rewind = await wait_rewind(bench, rewinds + 1)
        bench.hold_delay = (0, 12)
        assert rewind == (base + 2, 1, 0, 0), f"QP {qpn} rewound to {rewind}"
        write = bench.qpc_writes[-1][1]
        assert field_get(write, SEND_PSN) == base + 2 and field_get(write, SEND_WQE) == 1
        assert bench.got.get(qpn, 0) == 1
        if syndrome >> 5 == 1:
            assert bench.timers.get(qpn) == (TMR_RNR, 3)
            bench.fire(qpn, TMR_RNR)
        await bench.drain(400)

        # the Write goes out again and its ACK ends the replay
        bench.iss.queue.extend([
            {"kind": ISS_MESSAGE, "qpn": qpn, "wqe_idx": 1, "slots": slots[1],
             "wqe_op": WQE_WRITE, "first_psn": base + 2, "last_psn": base + 4, "done": 1},
            {"kind": ISS_REPLAY, "qpn": qpn, "wqe_idx": 1, "slots": slots[1],
             "wqe_op": WQE_WRITE, "first_psn": base + 3, "last_psn": base + 3, "done": 1},
            {"kind": ISS_REPLAY, "qpn": qpn, "wqe_idx": 1, "slots": slots[1],
             "wqe_op": WQE_WRITE, "first_psn": base + 4, "last_psn": base + 4, "done": 1}])
        await bench.drain(400)
        bench.ack.queue.append({"qpn": qpn, "psn": psn_add(base, 4)})
        await bench.drain(400)
        assert not bench.model.qps[qpn].replay

    check_all_completed(bench, requesters)
    assert int(probe(dut, "free_len").value) == int(probe(dut, "fresh").value), "entries lost"
    assert len(bench.parts) == 4
    check_parts(bench)


async def fill_tracking_rams(dut, rng):
    """Random power-up contents in the tracking pool and links."""
    pool = dut.u_mem.u_pool.g_flops.mem
    links = dut.u_mem.u_links.g_flops.mem
    for index in range(POOL_ENTRIES):
        pool[index].value = rng.getrandbits(POOL_WIDTH)
        links[index].value = rng.getrandbits(LINK_WIDTH)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_move_of_emptied_list(dut):
    """QPs send a few messages, all acknowledged and completed, and are then moved to ERROR or
    RESET. The tracking RAMs start with random contents, so a list that reads a link word it
    never wrote sends the move to a random address, which the RAM range checks catch."""
    rng = random.Random(82)
    rounds = 3
    qps = 12
    bench = PartBench(dut, 82)
    await bench.start()
    for round_index in range(rounds):
        for channel in bench.channels:
            channel.queue.clear()
        bench.model = EmptyListModel()
        bench.got = {}
        bench.credits = 0
        bench.requesters = {}
        bench.contexts = {}
        await RisingEdge(dut.clk)
        await fill_tracking_rams(dut, rng)
        await bench.reset(3)
        await bench.run(2)

        # fresh QPs in every round, because a reset leaves the QP table as it was
        requesters = [Requester(bench, 100 + 100 * round_index + 7 * index, index % 32,
                                rng.getrandbits(24)) for index in range(qps)]
        for requester in requesters:
            requester.configure()
        await bench.run(5)
        for requester in requesters:
            for _ in range(rng.randint(1, 3)):
                requester.message(rng.choice((WQE_SEND, WQE_WRITE)), rng.randint(1, 4))
        await bench.drain(2000)
        for requester in requesters:
            bench.ack.queue.append({"qpn": requester.qpn, "psn": psn_add(requester.psn, -1)})
        await bench.drain(2000)
        check_all_completed(bench, requesters)

        moves = []
        for index, requester in enumerate(requesters):
            state = QPS_ERROR if (index + round_index) % 2 else QPS_RESET
            requester.modify(state)
            moves.append(state)
        await bench.drain(20000)
        assert [o.kind for o in bench.outcomes[-qps:]] == [
            "error" if state == QPS_ERROR else "reset" for state in moves]
        for requester, state in zip(requesters, moves):
            assert bench.model.qps[requester.qpn].state == state
        assert int(probe(dut, "free_len").value) == int(probe(dut, "fresh").value), "entries lost"
        check_parts(bench)
        dut._log.info("round %d: %d moves of emptied lists", round_index, qps)
