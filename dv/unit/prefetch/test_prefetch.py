# =============================================================================
# test_prefetch.py : WQE prefetch against a model of rings and slots
# =============================================================================

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

TOPLEVEL = "lyr_wqe_prefetch"
SOURCES = [
    "rtl/lyr_pkg.sv",
    "rtl/lyr_fifo.sv",
    "rtl/lyr_skid.sv",
    "rtl/lyr_ram_1p.sv",
    "rtl/lyr_ram_1r1w.sv",
    "rtl/lyr_wqe_prefetch_pkg.sv",
    "rtl/lyr_wqe_prefetch_slots.sv",
    "rtl/lyr_wqe_prefetch_wait.sv",
    "rtl/lyr_wqe_prefetch_stream.sv",
    "rtl/lyr_wqe_prefetch_decide.sv",
    "rtl/lyr_wqe_prefetch_drain.sv",
    "rtl/lyr_wqe_prefetch_fetch.sv",
    "rtl/lyr_wqe_prefetch_inputs.sv",
    "rtl/lyr_wqe_prefetch_pick.sv",
    "rtl/lyr_wqe_prefetch_ring.sv",
    "rtl/lyr_wqe_prefetch.sv",
]

# -----------------------------------------------------------------------------
# Sizes and layouts
# -----------------------------------------------------------------------------

PERIOD_PS = 1740
IDX_MASK = 0xFFFF
SLOTS = 128
CAP = 16
RESERVE = 4
SLOT_BYTES = 64
BEAT_BYTES = 32
ID_BASE = 32
HEAD_LATENCY = 4
DATA_MASK = (1 << 256) - 1
RESP_OKAY = 0


def pack_doorbell(qpn, pi):
    return (qpn << 16) | (pi & IDX_MASK)


def pack_ring_cfg(qpn, base, log_size, start):
    return (qpn << 76) | (base << 20) | (log_size << 16) | (start & IDX_MASK)


def pack_r(rid, data, last):
    return (rid << 259) | ((data & DATA_MASK) << 3) | (RESP_OKAY << 1) | int(last)


def unpack_ar(value):
    return (value >> 104) & 0x3F, (value >> 40) & ((1 << 64) - 1), (value >> 32) & 0xFF


def unpack_wqe(value):
    return (value >> 20) & DATA_MASK, (value >> 17) & 7, (value >> 16) & 1, value & IDX_MASK


def unpack_work_upd(value):
    return value >> 2, (value >> 1) & 1, value & 1


FLUSH_REWIND = 0
FLUSH_ERROR = 1
FLUSH_RESET = 2


def pack_flush(qpn, index, mode):
    return (qpn << 18) | ((index & IDX_MASK) << 2) | mode


def unpack_flush_rec(value):
    return value >> 21, (value >> 5) & IDX_MASK, (value >> 2) & 7, value & 3


class TestFailure(Exception):
    pass


def signal(dut, path):
    handle = dut
    for name in path.split("."):
        handle = getattr(handle, name)
    return handle


def check(condition, message):
    if not condition:
        raise TestFailure(message)


# -----------------------------------------------------------------------------
# Software rings and the reference model
# -----------------------------------------------------------------------------


class Wqe:
    def __init__(self, index, count, slots):
        self.index = index
        self.count = count
        self.slots = slots
        opcode = slots[0][0]
        self.op = opcode if opcode <= 2 else 0


class Ring:
    """One QP's ring in host memory, the indices software and the engine own, and the WQEs posted."""

    def __init__(self, qpn, addr, log_size, start, rng):
        self.qpn = qpn
        self.addr = addr
        self.log_size = log_size
        self.size = 1 << log_size
        self.rng = rng
        self.memory = {}
        self.pi = start
        self.doorbell_pi = start
        self.fetch_index = start
        self.release_index = start
        self.posted = deque()
        self.streams = 0
        self.posted_total = 0
        self.delivered = set()
        self.in_flight = {}
        self.flush_mode = False
        self.stopped = False
        self.records = 0

    def held(self):
        return (self.fetch_index - self.release_index) & IDX_MASK

    def room(self):
        return self.size - ((self.pi - self.release_index) & IDX_MASK)

    def post(self, count, stored_count=None, opcode=None):
        slots = []
        for k in range(count):
            body = bytearray(self.rng.randbytes(SLOT_BYTES))
            if k == 0:
                body[2] = count if stored_count is None else stored_count
                if opcode is not None:
                    body[0] = opcode
            index = (self.pi + k) & IDX_MASK
            self.memory[index % self.size] = bytes(body)
            self.delivered.discard(index)
            slots.append(bytes(body))
        self.posted.append(Wqe(self.pi, count, slots))
        self.posted_total += 1
        self.pi = (self.pi + count) & IDX_MASK

    def read(self, addr, beats):
        offset = addr - self.addr
        data = []
        for beat in range(beats):
            position = offset + beat * BEAT_BYTES
            slot = self.memory.get(position // SLOT_BYTES, bytes(SLOT_BYTES))
            half = position % SLOT_BYTES
            data.append(int.from_bytes(slot[half : half + BEAT_BYTES], "little"))
        return data

    def head_fetched(self):
        if not self.posted:
            return False
        head = self.posted[0]
        return all(((head.index + k) & IDX_MASK) in self.delivered for k in range(head.count))


class Harness:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.rings = {}
        self.retired = []
        self.region = 0x1_0000_0000
        self.error = None

        # software side
        self.doorbells = deque()
        self.ring_cfgs = deque()

        # scheduler model
        self.fetch_needed = deque()
        self.fetch_needed_set = set()
        self.fetch_current = None
        self.has_work = set()
        self.busy = set()
        self.blocked = set()
        self.rtx_mask = 0
        self.grant_order = deque()
        self.grant_set = set()
        self.work_updates = []
        self.cfg_pending = {}
        self.fetch_need_count = 0
        self.flush_request = None
        self.flushes_done = 0
        self.after_flush = None
        self.db_taken = {}
        self.void_record = None
        self.void_records = 0
        self.records = []
        self.rec_ready_rate = 1.0
        self.rec_hold = False

        # segmenter model
        self.head_queue = deque()
        self.streaming = deque()
        self.beats = []
        self.releases = deque()
        self.release_delay = (0, 6)
        self.wqe_ready_rate = 1.0
        self.head_accepts = []
        self.beat_cycles = []

        # host memory model
        self.ar_ready_rate = 1.0
        self.r_mode = "random"
        self.r_rate = 1.0
        self.reverse_batch = 2
        self.latency = (2, 30)
        self.reverse_wait = 0
        self.bursts = []
        self.ar_log = []
        self.max_total_held = 0
        self.stale_slots = 0
        self.check_reserve = True
        self.completed = []
        self.events = {}
        self.probes = {
            "cap waits": dut.u_wait.set_cap,
            "slot waits": dut.u_wait.set_free,
            "reserve waits": dut.u_slots.starve_en,
            "reserve wakes": dut.u_slots.pick_take,
            "slot wakes": dut.u_wait.wake_take,
            "stale frees": dut.u_slots.stale_en,
        }

    # ---- software ----------------------------------------------------------

    def add_ring(self, qpn, log_size, start, offset=None, addr=None):
        if addr is None:
            if offset is None:
                offset = self.rng.randrange(16) * 256
            addr = self.region + offset
            self.region += ((1 << log_size) * SLOT_BYTES + offset + 0xFFFFF) & ~0xFFFFF
        ring = Ring(qpn, addr, log_size, start, self.rng)
        self.configure(ring)
        return ring

    def configure(self, ring):
        self.rings[ring.qpn] = ring
        self.ring_cfgs.append((ring.qpn, ring.addr >> 8, ring.log_size, ring.pi))
        self.cfg_pending[ring.qpn] = self.cfg_pending.get(ring.qpn, 0) + 1

    def post(self, qpn, counts, ring_doorbell=True):
        ring = self.rings[qpn]
        for count in counts:
            ring.post(count)
        if ring_doorbell:
            self.ring_doorbell(qpn)

    def set_rtx_block(self, qpn, blocked):
        """Block or unblock a QP as the retransmit unit does; a clear asks for a fetch, as the scheduler does."""
        if blocked:
            self.rtx_mask |= 1 << qpn
            return
        self.rtx_mask &= ~(1 << qpn)
        if qpn not in self.fetch_needed_set and qpn != self.fetch_current:
            self.fetch_needed.append(qpn)
            self.fetch_needed_set.add(qpn)

    def ring_doorbell(self, qpn):
        ring = self.rings[qpn]
        self.doorbells.append((qpn, ring.pi))

    def outstanding(self):
        return sum(len(ring.posted) for ring in self.rings.values())

    # ---- per-cycle drive ---------------------------------------------------

    def drive(self):
        dut = self.dut
        rng = self.rng

        # software rings a QP only once its ring is written
        ring_ready = self.doorbells and all(cfg[0] != self.doorbells[0][0] for cfg in self.ring_cfgs)
        dut.db_valid.value = int(bool(ring_ready))
        if ring_ready:
            qpn, pi = self.doorbells[0]
            dut.db.value = pack_doorbell(qpn, pi)

        dut.ring_cfg_valid.value = int(bool(self.ring_cfgs))
        if self.ring_cfgs:
            dut.ring_cfg.value = pack_ring_cfg(*self.ring_cfgs[0])

        # fetch picker, one request at a time
        if self.fetch_current is None and self.fetch_needed:
            self.fetch_current = self.fetch_needed.popleft()
            self.fetch_needed_set.discard(self.fetch_current)
        dut.fetch_req_valid.value = int(self.fetch_current is not None)
        if self.fetch_current is not None:
            dut.fetch_req.value = self.fetch_current

        # send picker
        for _ in range(len(self.grant_order)):
            qpn = self.grant_order[0]
            self.grant_order.rotate(-1)
            if qpn in self.has_work and qpn not in self.busy and qpn not in self.blocked:
                self.busy.add(qpn)
                self.head_queue.append(qpn)
                break
        dut.head_req_valid.value = int(bool(self.head_queue))
        if self.head_queue:
            dut.head_req.value = self.head_queue[0]

        dut.wqe_ready.value = int(rng.random() < self.wqe_ready_rate)

        ready_release = self.releases and self.releases[0][0] <= self.cycle
        dut.release_valid.value = int(bool(ready_release))
        if ready_release:
            dut.rel.value = self.releases[0][1]

        dut.flush_valid.value = int(self.flush_request is not None)
        if self.flush_request is not None:
            qpn, index, _, mode = self.flush_request
            dut.flush.value = pack_flush(qpn, index, mode)

        dut.flush_rec_ready.value = int(not self.rec_hold and rng.random() < self.rec_ready_rate)

        dut.rtx_blocked.value = self.rtx_mask

        dut.ar_ready.value = int(rng.random() < self.ar_ready_rate)
        self.drive_r()

    def drive_r(self):
        dut = self.dut
        self.r_pick = None
        live = [burst for burst in self.bursts if burst["ready_at"] <= self.cycle]
        if self.r_mode == "reverse":
            waiting = len(live) < self.reverse_batch and self.reverse_wait > 0
            if waiting:
                self.reverse_wait -= 1
                live = []
            elif live:
                started = [burst for burst in live if burst["sent"] > 0]
                live = started or [max(live, key=lambda burst: burst["order"])]
        elif self.r_mode == "inorder":
            live = live[:1]
        if live and self.rng.random() < self.r_rate:
            self.r_pick = self.rng.choice(live)
        dut.r_valid.value = int(self.r_pick is not None)
        if self.r_pick is not None:
            burst = self.r_pick
            beat = burst["sent"]
            dut.r.value = pack_r(burst["id"], burst["data"][beat], beat == burst["beats"] - 1)

    # ---- per-cycle sample --------------------------------------------------

    def sample(self):
        dut = self.dut

        if dut.db_valid.value and dut.db_ready.value:
            qpn = self.doorbells.popleft()[0]
            self.db_taken[qpn] = self.cycle
        if dut.ring_cfg_valid.value and dut.ring_cfg_ready.value:
            qpn = self.ring_cfgs.popleft()[0]
            if qpn not in self.grant_set:
                self.grant_set.add(qpn)
                self.grant_order.append(qpn)
        if dut.fetch_req_valid.value and dut.fetch_req_ready.value:
            self.fetch_current = None

        if dut.flush_valid.value and dut.flush_ready.value:
            # the flush is acknowledged with the update that clears has-work, in every mode
            update = unpack_work_upd(int(dut.work_upd.value)) if dut.work_upd_valid.value else None
            check(
                update == (self.flush_request[0], 0, 0),
                f"cycle {self.cycle}: flush_ready without the has-work clear of QP {self.flush_request[0]}",
            )
            self.flush_applied()

        if dut.flush_rec_valid.value and dut.flush_rec_ready.value:
            self.flush_record(*unpack_flush_rec(int(dut.flush_rec.value)))

        if dut.fetch_need_valid.value:
            qpn = int(dut.fetch_need_qpn.value)
            self.fetch_need_count += 1
            if qpn not in self.fetch_needed_set and qpn != self.fetch_current:
                self.fetch_needed.append(qpn)
                self.fetch_needed_set.add(qpn)

        if dut.work_upd_valid.value:
            self.work_update(*unpack_work_upd(int(dut.work_upd.value)))

        if dut.head_req_valid.value and dut.head_req_ready.value:
            qpn = self.head_queue.popleft()
            self.streaming.append(qpn)
            self.head_accepts.append(self.cycle)

        if dut.wqe_valid.value and dut.wqe_ready.value:
            self.wqe_beat(*unpack_wqe(int(dut.wqe.value)))

        if dut.release_valid.value and dut.release_ready.value:
            _, qpn = self.releases.popleft()
            self.release(qpn)

        if dut.ar_valid.value and dut.ar_ready.value:
            self.ar(*unpack_ar(int(dut.ar.value)))

        if self.r_pick is not None and dut.r_ready.value:
            self.r_beat(self.r_pick)

        # internal events, counted to show what a test reached
        for name, signal in self.probes.items():
            if signal.value:
                self.events[name] = self.events.get(name, 0) + 1
        if dut.is_drain_rel.value and dut.u_pick.s3_skip.value:
            self.events["voided releases"] = self.events.get("voided releases", 0) + 1

    # ---- scheduler and segmenter models ------------------------------------

    def work_update(self, qpn, has_work, clear_busy):
        self.work_updates.append((self.cycle, qpn, has_work, clear_busy))
        ring = self.rings[qpn]

        # reports from before a rewrite of the ring are void, up to the rewrite's own update
        if self.cfg_pending.get(qpn, 0):
            check(not clear_busy, f"cycle {self.cycle}: clear_busy for QP {qpn} during its rewrite")
            if not has_work:
                self.cfg_pending[qpn] -= 1
                self.has_work.discard(qpn)
            return
        if clear_busy:
            check(qpn in self.busy, f"cycle {self.cycle}: clear_busy for QP {qpn} that is not busy")
            self.busy.discard(qpn)
        elif has_work:
            check(qpn not in self.has_work, f"cycle {self.cycle}: QP {qpn} reported complete twice")
        if has_work:
            check(not ring.flush_mode, f"cycle {self.cycle}: QP {qpn} in flush mode reported with work")
            check(not ring.stopped, f"cycle {self.cycle}: QP {qpn} in reset reported with work")
            check(ring.head_fetched(), f"cycle {self.cycle}: QP {qpn} has_work before its head WQE arrived")
            self.has_work.add(qpn)
        else:
            self.has_work.discard(qpn)

    def wqe_beat(self, data, beat, last, wqe_idx):
        self.beat_cycles.append(self.cycle)
        check(self.streaming, f"cycle {self.cycle}: WQE beat with no head request")
        qpn = self.streaming[0]
        ring = self.rings[qpn]
        head = ring.posted[0]
        number = len(self.beats)
        check(wqe_idx == head.index, f"QP {qpn}: wqe_idx {wqe_idx:#x}, expected {head.index:#x}")
        check(beat == number, f"QP {qpn}: beat number {beat}, expected {number}")
        expected = head.slots[number // 2][(number % 2) * BEAT_BYTES : (number % 2 + 1) * BEAT_BYTES]
        check(
            data == int.from_bytes(expected, "little"),
            f"QP {qpn} WQE {head.index:#x}: data of beat {number} differs",
        )
        check(last == (number == 2 * head.count - 1), f"QP {qpn}: last flag on beat {number}")
        self.beats.append(data)
        if last:
            self.streaming.popleft()
            self.beats = []
            delay = self.rng.randint(*self.release_delay)
            self.releases.append((self.cycle + delay, qpn))

    def flush(self, qpn, index, wqes, mode=FLUSH_REWIND):
        """Ask for a flush of the QP's slots and a refetch from index; wqes are all posted in order."""
        self.flush_request = (qpn, index, wqes, mode)
        self.cfg_pending[qpn] = self.cfg_pending.get(qpn, 0) + 1

    def flush_applied(self):
        qpn, index, wqes, mode = self.flush_request
        self.flush_request = None
        self.flushes_done += 1
        ring = self.rings[qpn]
        self.stale_slots += sum(len(b["slots"]) for b in self.bursts if b["ring"] is ring)
        for burst in self.bursts:
            if burst["ring"] is ring:
                burst["stale"] = True

        # WQEs posted while the flush waited are refetched as well
        listed = list(wqes) + [w for w in ring.posted if all(w is not x for x in wqes)]
        ring.fetch_index = index
        ring.release_index = index
        ring.delivered.clear()
        ring.flush_mode = mode == FLUSH_ERROR
        ring.stopped = mode == FLUSH_RESET

        # a record already offered is still delivered, for the WQE as it was before the flush
        if self.dut.flush_rec_valid.value:
            offered = unpack_flush_rec(int(self.dut.flush_rec.value))
            if offered[0] == qpn:
                self.void_record = offered
        if mode == FLUSH_RESET:
            ring.posted = deque()
        else:
            start = next((k for k, wqe in enumerate(listed) if wqe.index == index), None)
            if start is None:
                check(index == ring.pi, f"QP {qpn}: flush to {index:#x}, which is no posted WQE")
                start = len(listed)
            ring.posted = deque(listed[start:])
        self.has_work.discard(qpn)
        if self.after_flush is not None:
            self.after_flush()

    def flush_record(self, qpn, wqe_idx, slots, op):
        self.records.append((self.cycle, qpn, wqe_idx, slots, op))
        if self.void_record == (qpn, wqe_idx, slots, op):
            self.void_record = None
            self.void_records += 1
            return
        check(qpn in self.rings, f"cycle {self.cycle}: flush record for unknown QP {qpn}")
        ring = self.rings[qpn]
        check(ring.flush_mode, f"cycle {self.cycle}: flush record for QP {qpn} not in flush mode")
        check(ring.posted, f"cycle {self.cycle}: flush record for QP {qpn} with nothing posted")
        head = ring.posted[0]
        check(wqe_idx == head.index, f"QP {qpn}: flush record for WQE {wqe_idx:#x}, expected {head.index:#x}")
        check(slots == head.count, f"QP {qpn} WQE {wqe_idx:#x}: {slots} slots, expected {head.count}")
        check(op == head.op, f"QP {qpn} WQE {wqe_idx:#x}: opcode {op}, expected {head.op}")
        check(ring.head_fetched(), f"cycle {self.cycle}: QP {qpn} flush record before its WQE arrived")
        ring.posted.popleft()
        ring.release_index = (ring.release_index + head.count) & IDX_MASK
        ring.records += 1

    def release(self, qpn):
        ring = self.rings[qpn]
        head = ring.posted.popleft()
        ring.streams += 1
        ring.release_index = (ring.release_index + head.count) & IDX_MASK
        self.has_work.discard(qpn)

    # ---- host memory model -------------------------------------------------

    def ar(self, rid, addr, length):
        check(ID_BASE <= rid < ID_BASE + 4, f"AR id {rid}")
        check(all(burst["id"] != rid for burst in self.bursts), f"AR id {rid} reused while in flight")
        check(length in (1, 3, 5, 7), f"AR length {length}")
        beats = length + 1
        check((addr % 4096) + beats * BEAT_BYTES <= 4096, f"AR {addr:#x} len {length} crosses 4 KB")
        check((addr % 256) + beats * BEAT_BYTES <= 256, f"AR {addr:#x} crosses a 256-byte boundary")
        rings = list(self.rings.values()) + self.retired
        ring = next((r for r in rings if r.addr <= addr < r.addr + r.size * SLOT_BYTES), None)
        check(ring is not None, f"AR {addr:#x} outside every ring")
        check(not ring.stopped, f"cycle {self.cycle}: fetch for QP {ring.qpn} in reset")
        count = beats // 2
        expected = ring.addr + (ring.fetch_index % ring.size) * SLOT_BYTES
        check(addr == expected, f"QP {ring.qpn}: fetch at {addr:#x}, expected {expected:#x}")
        check(ring.fetch_index % ring.size + count <= ring.size, f"QP {ring.qpn}: fetch passes the ring end")
        check(((ring.pi - ring.fetch_index) & IDX_MASK) >= count, f"QP {ring.qpn}: fetch past the producer index")

        # reserve rule: a fetch that leaves fewer than four slots free completes a short head
        held_before = ring.held()
        total_before = sum(r.held() for r in self.rings.values()) + self.stale_slots
        free_after = SLOTS - total_before - count
        if self.check_reserve and free_after < RESERVE:
            head = ring.posted[0] if ring.posted else None
            check(
                head is not None and held_before < head.count and head.index in ring.delivered,
                f"cycle {self.cycle}: QP {ring.qpn} took reserve slots without a short head WQE",
            )
            check(count <= head.count - held_before, f"QP {ring.qpn} took more reserve slots than its head lacks")

        slots = [(ring.fetch_index + k) & IDX_MASK for k in range(count)]
        ring.fetch_index = (ring.fetch_index + count) & IDX_MASK
        check(ring.held() <= CAP, f"QP {ring.qpn} holds {ring.held()} slots")
        total = sum(r.held() for r in self.rings.values()) + self.stale_slots
        check(total <= SLOTS, f"{total} slots held")
        self.max_total_held = max(self.max_total_held, total)
        self.ar_log.append((self.cycle, ring.qpn, addr, count))

        order = len(self.ar_log)
        self.bursts.append(
            {
                "id": rid,
                "ring": ring,
                "slots": slots,
                "beats": beats,
                "sent": 0,
                "data": ring.read(addr, beats),
                "order": order,
                "ready_at": self.cycle + self.rng.randint(*self.latency),
            }
        )

    def r_beat(self, burst):
        burst["sent"] += 1
        if burst["sent"] % 2 == 0 and not burst.get("stale"):
            burst["ring"].delivered.add(burst["slots"][burst["sent"] // 2 - 1])
        if burst["sent"] == burst["beats"]:
            if burst.get("stale"):
                self.stale_slots -= len(burst["slots"])
            self.bursts.remove(burst)
            self.completed.append(burst["order"])

    # ---- run ---------------------------------------------------------------

    async def step(self):
        await FallingEdge(self.dut.clk)
        self.drive()
        await ReadOnly()
        self.sample()
        self.cycle += 1

    async def run_until(self, done, limit, what):
        for _ in range(limit):
            await self.step()
            if done():
                return
        raise TestFailure(f"{what} not finished after {limit} cycles (cycle {self.cycle})")

    async def drain(self, limit=200000):
        await self.run_until(
            lambda: self.outstanding() == 0
            and not self.releases
            and not self.doorbells
            and not self.ring_cfgs
            and not self.bursts,
            limit,
            "traffic",
        )

    async def check_idle(self):
        dut = self.dut
        streams = sum(ring.streams for ring in self.rings.values())
        dut._log.info(
            "cycle %d: %d WQEs streamed, %d flush records, %d fetches, %d fetch_need pulses, at most %d slots held",
            self.cycle,
            streams,
            len(self.records),
            len(self.ar_log),
            self.fetch_need_count,
            self.max_total_held,
        )
        if self.events:
            dut._log.info("events: %s", ", ".join(f"{name} {count}" for name, count in sorted(self.events.items())))
        for _ in range(16):
            await self.step()
        if dut.active.value:
            parts = ("slots_active", "wait_active", "stream_active", "drain_active", "commit_q", "u_fetch.fetch_busy",
                     "u_fetch.fetch_stale", "ar_valid", "done_valid", "in_r_valid", "s1_valid", "in_fetch_valid",
                     "src_valid", "src_elig", "done_fid", "u_fetch.done_count", "pick_any")
            states = ", ".join(f"{name} {signal(dut, name).value}" for name in parts)
            raise TestFailure(f"prefetch still active 16 cycles after the last transfer ({states})")
        check(int(dut.u_slots.free_count.value) == SLOTS, f"{int(dut.u_slots.free_count.value)} slots free at idle")


async def start(dut, seed, **settings):
    cocotb.start_soon(Clock(dut.clk, PERIOD_PS, unit="ps").start())
    harness = Harness(dut, seed)
    for key, value in settings.items():
        setattr(harness, key, value)
    for name in (
        "db_valid",
        "ring_cfg_valid",
        "fetch_req_valid",
        "head_req_valid",
        "release_valid",
        "r_valid",
        "ar_ready",
        "wqe_ready",
        "flush_valid",
        "flush_rec_ready",
    ):
        getattr(dut, name).value = 0
    dut.flush.value = 0
    dut.rtx_blocked.value = 0
    dut.db.value = 0
    dut.ring_cfg.value = 0
    dut.fetch_req.value = 0
    dut.head_req.value = 0
    dut.rel.value = 0
    dut.r.value = 0
    dut.rst_n.value = 0
    for _ in range(5):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
    return harness


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_ring_wrap(dut):
    """Small rings wrap many times, with WQEs of one to four slots across the wrap and 256-byte boundaries."""
    h = await start(dut, 101, latency=(2, 40), ar_ready_rate=0.7, wqe_ready_rate=0.8)
    sizes = {3: 4, 9: 4, 17: 5, 1000: 6}
    for qpn, log_size in sizes.items():
        h.add_ring(qpn, log_size, h.rng.randrange(1 << 16))
    totals = {qpn: 0 for qpn in sizes}
    target = 120

    def feed():
        for qpn, ring in h.rings.items():
            if totals[qpn] >= target:
                continue
            counts = []
            while totals[qpn] < target and len(counts) < 3:
                count = h.rng.randint(1, 4)
                if ring.room() - sum(counts) < count:
                    break
                counts.append(count)
                totals[qpn] += 1
            for count in counts:
                ring.post(count)
            if counts:
                h.ring_doorbell(qpn)

    for _ in range(100000):
        if h.rng.random() < 0.05:
            feed()
        await h.step()
        if all(t >= target for t in totals.values()) and h.outstanding() == 0 and not h.releases:
            break
    await h.drain()
    for qpn, ring in h.rings.items():
        check(ring.streams == target, f"QP {qpn}: {ring.streams} WQEs streamed")
    await h.check_idle()


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_reverse_return(dut):
    """One doorbell for eight WQEs, fetches returned newest first, a 2-slot WQE straddling two fetches."""
    h = await start(dut, 202, r_mode="reverse", reverse_batch=2, latency=(0, 0))
    ring = h.add_ring(7, 6, 0, offset=0)
    h.post(7, [1, 1, 1, 2, 1, 1, 1], ring_doorbell=False)
    h.reverse_wait = 400
    await h.run_until(lambda: not h.ring_cfgs, 100, "ring configuration")
    h.ring_doorbell(7)
    await h.drain()
    check(ring.streams == 7, f"{ring.streams} WQEs streamed")
    firsts = [entry for entry in h.ar_log if entry[1] == 7][:2]
    check([entry[3] for entry in firsts] == [4, 4], f"fetch sizes {[entry[3] for entry in firsts]}")
    check(h.completed[:2] == [2, 1], f"fetches returned in order {h.completed[:2]}")
    await h.check_idle()

    # the straddling WQE (slots 3 and 4) and the one after it, with the later fetch returned first
    h.reverse_wait = 400
    h.post(7, [3, 2, 1, 2], ring_doorbell=True)
    await h.drain()
    check(h.completed[2:4] == [4, 3], f"fetches returned in order {h.completed[2:4]}")
    await h.check_idle()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_cap_and_reserve(dut):
    """Many QPs compete for the 128 slots: the 16-slot cap, the four reserved slots and the wake-ups."""
    h = await start(dut, 303, latency=(5, 80), release_delay=(0, 40), wqe_ready_rate=0.5)
    qpns = list(range(40, 80))
    for qpn in qpns:
        h.add_ring(qpn, 6, h.rng.randrange(1 << 16))
    for _ in range(4):
        for qpn in qpns:
            ring = h.rings[qpn]
            counts = []
            while len(counts) < 20:
                count = h.rng.choice([1, 1, 2, 3, 4])
                if ring.room() - sum(counts) < count:
                    break
                counts.append(count)
            h.post(qpn, counts)
        await h.drain()
    check(h.max_total_held > SLOTS - 2 * RESERVE, f"buffer never filled ({h.max_total_held} slots)")
    await h.check_idle()


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_slot_cap(dut):
    """A QP with 40 WQEs posted holds 16 slots, and its own releases restart the fetch."""
    h = await start(dut, 333, latency=(2, 20))
    ring = h.add_ring(77, 6, 0xFFE0, offset=0x300)
    h.blocked.add(77)
    await h.run_until(lambda: not h.ring_cfgs, 100, "ring configuration")
    h.post(77, [1] * 40)
    await h.run_until(lambda: ring.held() == CAP and not h.bursts, 5000, "fetch to the cap")
    for _ in range(200):
        await h.step()
    check(ring.held() == CAP, f"QP holds {ring.held()} slots")
    check(h.events.get("cap waits", 0) > 0, "no fetch waited on the cap")
    h.blocked.clear()
    await h.drain()
    check(ring.streams == 40, f"{ring.streams} WQEs streamed")
    await h.check_idle()


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_reserve_completes_short_heads(dut):
    """Blocked QPs fill the buffer, and WQEs split by 256-byte boundaries still complete from the reserve."""
    h = await start(dut, 404, latency=(3, 20))
    hogs = list(range(100, 108))
    for qpn in hogs:
        h.add_ring(qpn, 5, 0, offset=0)
        h.blocked.add(qpn)
    await h.run_until(lambda: not h.ring_cfgs, 100, "ring configuration")
    for qpn in hogs:
        h.post(qpn, [1] * 16 if qpn != hogs[-1] else [1] * 4)
    await h.run_until(lambda: sum(r.held() for r in h.rings.values()) == 116 and not h.bursts, 20000, "fill")

    # 4-slot WQEs one slot before a 256-byte boundary take one slot each, down to the reserve
    shorts = list(range(200, 208))
    for qpn in shorts:
        h.add_ring(qpn, 4, 3, offset=0)
    await h.run_until(lambda: not h.ring_cfgs, 200, "ring configuration")
    for qpn in shorts:
        h.post(qpn, [4, 1])
    await h.run_until(lambda: sum(r.held() for r in h.rings.values()) >= 124, 5000, "first slots")

    ordinary = list(range(300, 320))
    for qpn in ordinary:
        h.add_ring(qpn, 4, 0, offset=0)
    await h.run_until(lambda: not h.ring_cfgs, 200, "ring configuration")
    for qpn in ordinary:
        h.post(qpn, [1, 2])
    await h.run_until(lambda: all(h.rings[q].streams >= 1 for q in shorts), 40000, "short heads")
    check(h.events.get("reserve waits", 0) > 0, "no short head waited for the reserve")
    h.blocked.clear()
    await h.drain()
    await h.check_idle()


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_reserve_exact_fit(dut):
    """A short head that needs three slots is woken when exactly three become free."""
    h = await start(dut, 454, latency=(20, 30))
    hogs = list(range(100, 108))
    for qpn in hogs:
        h.add_ring(qpn, 5, 0, offset=0)
    keep = h.add_ring(210, 4, 2, offset=0)
    short_a = h.add_ring(211, 4, 3, offset=0)
    short_b = h.add_ring(212, 4, 3, offset=0)
    h.blocked.update(hogs + [210, 211, 212])
    await h.run_until(lambda: not h.ring_cfgs, 200, "ring configuration")
    for qpn in hogs:
        h.post(qpn, [1] * 16 if qpn != hogs[-1] else [1] * 8)
    await h.run_until(lambda: sum(r.held() for r in h.rings.values()) == 120 and not h.bursts, 20000, "fill")

    # 2 + 1 + 1 slots leave the four reserved ones, then one short head takes three of them
    h.post(210, [2])
    await h.run_until(lambda: keep.held() == 2 and not h.bursts, 2000, "kept WQE")
    h.post(211, [4])
    h.post(212, [4])
    await h.run_until(
        lambda: {short_a.held(), short_b.held()} == {1, 4} and not h.bursts, 5000, "one short head"
    )
    starving = short_a if short_a.held() == 1 else short_b
    for _ in range(100):
        await h.step()
    check(starving.held() == 1, "the second short head took slots it could not complete with")

    # releasing the kept WQE frees exactly the three slots the starving head lacks
    h.blocked.discard(210)
    await h.run_until(lambda: starving.head_fetched(), 2000, "short head woken by an exact fit")
    h.blocked.clear()
    await h.drain()
    await h.check_idle()


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_doorbell_races_wrap(dut):
    """Doorbells land while fetches near the ring end and the 16-bit index wrap are in flight."""
    h = await start(dut, 505, latency=(1, 12), release_delay=(0, 3))
    ring = h.add_ring(511, 4, 0xFFF3, offset=0x700)
    await h.run_until(lambda: not h.ring_cfgs, 100, "ring configuration")
    posted = 0
    for _ in range(60000):
        if ring.room() >= 4 and posted < 300 and h.rng.random() < 0.3:
            ring.post(h.rng.choice([1, 1, 2, 4]))
            posted += 1
            h.ring_doorbell(511)
        await h.step()
        if posted >= 300 and h.outstanding() == 0 and not h.releases:
            break
    await h.drain()
    check(ring.streams == 300, f"{ring.streams} WQEs streamed")
    check(((ring.pi - 0xFFF3) & IDX_MASK) > 0x0D, "the 16-bit index did not wrap")
    await h.check_idle()


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_every_ring_size(dut):
    """Rings of 16 to 32,768 slots at 256-byte offsets inside a 4 KB page, started near the ring end."""
    h = await start(dut, 606, latency=(1, 10))
    for log_size in range(4, 16):
        size = 1 << log_size
        qpn = 600 + log_size
        offset = h.rng.choice([0xF00, 0xE00, 0x100, 0x700])
        h.add_ring(qpn, log_size, (size - h.rng.randint(1, 7)) & IDX_MASK, offset=offset)
    await h.run_until(lambda: not h.ring_cfgs, 200, "ring configuration")
    for _ in range(3):
        for qpn, ring in h.rings.items():
            counts = []
            while len(counts) < 10:
                count = h.rng.randint(1, 4)
                if ring.room() - sum(counts) < count:
                    break
                counts.append(count)
            h.post(qpn, counts)
        await h.drain()
    for ring in h.rings.values():
        check(ring.streams == ring.posted_total, f"QP {ring.qpn}: {ring.streams} WQEs streamed")
    await h.check_idle()


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_back_to_back_heads(dut):
    """Head requests for prefetched WQEs every two cycles stream with no gap after a fixed latency."""
    h = await start(dut, 707, latency=(1, 4), release_delay=(1000000, 1000000))
    qpns = list(range(20, 44))
    for qpn in qpns:
        h.add_ring(qpn, 4, 0, offset=0)
        h.blocked.add(qpn)
    await h.run_until(lambda: not h.ring_cfgs, 200, "ring configuration")
    for qpn in qpns:
        h.post(qpn, [1 if qpn % 3 else 2])
    await h.run_until(lambda: len(h.has_work) == len(qpns), 5000, "prefetch")

    h.head_accepts.clear()
    h.beat_cycles.clear()
    for qpn in qpns:
        h.busy.add(qpn)
        h.head_queue.append(qpn)
    await h.run_until(lambda: len(h.releases) == len(qpns), 2000, "head streams")

    accepts = h.head_accepts
    beats = h.beat_cycles
    expected_beats = sum(2 if qpn % 3 else 4 for qpn in qpns)
    check(len(beats) == expected_beats, f"{len(beats)} beats")
    check(beats[0] - accepts[0] == HEAD_LATENCY, f"first beat {beats[0] - accepts[0]} cycles after the request")
    check(beats[-1] - beats[0] == expected_beats - 1, "gap in the head stream")
    # requests are taken as fast as the WQEs ahead of them stream
    sizes = [2 if qpn % 3 else 4 for qpn in qpns]
    for k in range(1, len(accepts)):
        check(accepts[k] - accepts[0] <= sum(sizes[:k]), f"head request {k} accepted late")
    dut._log.info("head latency %d cycles, %d beats in %d cycles", beats[0] - accepts[0], len(beats),
                  beats[-1] - beats[0] + 1)

    # release everything
    h.releases = deque((h.cycle, qpn) for _, qpn in h.releases)
    h.blocked.clear()
    await h.drain()
    await h.check_idle()


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_ring_cfg_drops_stale(dut):
    """A QP rewritten with fetches in flight drops the old data and frees every slot."""
    h = await start(dut, 808, latency=(20, 60), check_reserve=False)
    old = h.add_ring(900, 6, 0, offset=0)
    other = h.add_ring(901, 6, 40, offset=0)
    await h.run_until(lambda: not h.ring_cfgs, 100, "ring configuration")
    h.blocked.add(900)
    h.post(900, [1, 2, 1, 4, 1, 1, 2, 1])
    h.post(901, [2, 1, 1, 1])
    await h.run_until(lambda: len(h.ar_log) >= 2 and any(b["ring"] is old for b in h.bursts), 2000, "fetch")

    # rewrite QP 900 to a new ring while its data is still in flight
    h.stale_slots = old.held()
    old.posted.clear()
    h.retired.append(old)
    new = Ring(900, old.addr + 0x10000, 5, 0x1234, h.rng)
    h.configure(new)
    h.blocked.discard(900)

    def stale_gone():
        if not any(b["ring"] is old for b in h.bursts):
            h.stale_slots = 0
            return True
        return False

    await h.run_until(lambda: not h.ring_cfgs, 100, "ring configuration")
    h.post(900, [1, 3, 1])
    await h.run_until(stale_gone, 5000, "stale data")
    await h.drain()
    check(new.streams == 3 and other.streams == 4, "WQEs after the rewrite")
    await h.check_idle()


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_reset_mid_traffic(dut):
    """Reset with fetches and streams in flight, requests held through reset and in its first cycle."""
    h = await start(dut, 909, latency=(10, 40), release_delay=(0, 10))
    for qpn in (1, 2, 3):
        h.add_ring(qpn, 5, h.rng.randrange(1 << 16))
    await h.run_until(lambda: not h.ring_cfgs, 100, "ring configuration")
    for qpn in (1, 2, 3):
        h.post(qpn, [h.rng.randint(1, 4) for _ in range(6)])
    await h.run_until(lambda: h.bursts and h.streaming, 2000, "traffic")

    # every request stays valid through reset and must not be taken
    for qpn in (1, 2, 3):
        h.ring_doorbell(qpn)
    for _ in range(4):
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        h.drive()
        await ReadOnly()
        for name in ("db_ready", "ring_cfg_ready", "fetch_req_ready", "release_ready", "head_req_ready", "r_ready"):
            check(not getattr(dut, name).value, f"{name} high in reset")
        check(not dut.ar_valid.value and not dut.wqe_valid.value, "output valid in reset")
        check(not dut.work_upd_valid.value and not dut.fetch_need_valid.value, "update valid in reset")

    # the host side forgets its outstanding reads with the block
    fresh = Harness(dut, 911)
    for name in ("latency", "release_delay"):
        setattr(fresh, name, getattr(h, name))
    h = fresh
    for qpn in (1, 2, 3):
        h.add_ring(qpn, 5, h.rng.randrange(1 << 16))
    await FallingEdge(dut.clk)
    h.drive()
    dut.rst_n.value = 1
    await ReadOnly()
    check(not dut.ring_cfg_ready.value, "ring_cfg taken in the cycle reset ends")
    await h.run_until(lambda: not h.ring_cfgs, 100, "ring configuration after reset")
    for qpn in (1, 2, 3):
        h.post(qpn, [h.rng.randint(1, 4) for _ in range(6)])
    await h.drain()
    await h.check_idle()


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_flush_refetch(dut):
    """A rewind drops the QP's slots and fetches in flight and refetches from an earlier WQE."""
    h = await start(dut, 1212, latency=(5, 40), check_reserve=False)
    ring = h.add_ring(700, 6, 0xFFF0)
    other = h.add_ring(701, 5, 0x40)
    await h.run_until(lambda: not h.ring_cfgs, 100, "ring configuration")
    h.post(700, [1, 2, 1, 3, 1, 2, 4, 1])
    h.post(701, [2, 1, 1])
    wqes = list(ring.posted)

    # two WQEs go out, then the QP is held with its later WQEs buffered
    await h.run_until(lambda: ring.streams >= 2, 4000, "first WQEs")
    h.blocked.add(700)
    await h.run_until(lambda: 700 not in h.busy and not any(b["ring"] is ring for b in h.bursts)
                      and ring.fetch_index == ring.pi, 4000, "buffered WQEs")
    held = sum(r.held() for r in h.rings.values())
    check(held >= ring.held() > 0, "nothing buffered for the flush to drop")

    # go back to the second WQE, already released once
    h.flush(700, wqes[1].index, wqes)
    await h.run_until(lambda: h.flush_request is None, 200, "flush")
    fetches = len(h.ar_log)
    await h.run_until(lambda: len(h.ar_log) > fetches, 400, "refetch")
    check(h.ar_log[fetches][2] == ring.addr + (wqes[1].index % ring.size) * SLOT_BYTES,
          "refetch does not start at the rewound WQE")
    h.blocked.discard(700)
    await h.drain()
    check(ring.streams == 2 + len(wqes) - 1, f"QP 700 streamed {ring.streams} WQEs")
    check(other.streams == 3, "other QP disturbed")

    # a flush with fetches in flight, to the oldest WQE still posted there
    h.post(700, [2, 1, 3, 1, 1])
    wqes = list(ring.posted)
    h.blocked.add(700)
    await h.run_until(lambda: any(b["ring"] is ring for b in h.bursts) and 700 not in h.busy, 2000,
                      "fetch in flight")
    h.flush(700, wqes[0].index, wqes)
    await h.run_until(lambda: h.flush_request is None, 200, "flush in flight")
    h.blocked.discard(700)
    await h.drain()
    check(h.stale_slots == 0, "stale slots left")
    check(h.flushes_done == 2, "flushes")
    await h.check_idle()


async def settle_held(h, qpn):
    """Block a QP and wait until no packet of it is between grant and release."""
    h.blocked.add(qpn)
    await h.run_until(
        lambda: qpn not in h.busy and all(q != qpn for _, q in h.releases) and qpn not in h.streaming,
        4000,
        f"QP {qpn} idle",
    )


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_error_flush_records(dut):
    """An error flush with old fetches in flight turns every WQE into a flush record, in ring order."""
    h = await start(dut, 1313, latency=(20, 60), check_reserve=False, rec_ready_rate=0.5)
    ring = h.add_ring(710, 6, 0xFFE8)
    other = h.add_ring(711, 5, 0x20)
    await h.run_until(lambda: not h.ring_cfgs, 100, "ring configuration")
    h.post(710, [1, 2, 3, 4, 1, 4, 2, 1])
    h.post(711, [2, 1, 4, 1, 3])

    # two WQEs go out, then the QP moves to error with later fetches still in flight
    await h.run_until(lambda: ring.streams >= 2, 4000, "first WQEs")
    await settle_held(h, 710)
    h.post(710, [3, 1, 2])
    await h.run_until(lambda: any(b["ring"] is ring for b in h.bursts), 2000, "fetch in flight")
    in_flight = sum(len(b["slots"]) for b in h.bursts if b["ring"] is ring)
    h.flush(710, ring.posted[0].index, list(ring.posted), FLUSH_ERROR)
    await h.run_until(lambda: h.flush_request is None, 200, "error flush")
    check(in_flight > 0, "no fetch in flight at the error flush")
    expected = len(ring.posted)

    # records wait while the completion side holds them off
    await h.run_until(lambda: ring.records >= 2, 4000, "first records")
    h.rec_hold = True
    await h.run_until(lambda: dut.flush_rec_valid.value == 1, 4000, "record offered")
    offered = int(dut.flush_rec.value)
    for _ in range(1500):
        await h.step()
        check(dut.flush_rec_valid.value == 1 and int(dut.flush_rec.value) == offered, "held record changed")
    h.rec_hold = False

    # WQEs posted after the error are flushed too, more than the slot cap of the QP
    h.post(710, [h.rng.randint(1, 4) for _ in range(14)])
    expected += 14
    h.blocked.discard(710)
    await h.drain()
    check(ring.records == expected, f"{ring.records} flush records, expected {expected}")
    check(ring.streams == 2, f"QP 710 streamed {ring.streams} WQEs in flush mode")
    check(other.streams == 5, "other QP disturbed")
    check(h.stale_slots == 0, "stale slots left")
    await h.check_idle()

    # a ring configuration ends flush mode and the QP sends again
    h.retired.append(ring)
    fresh = Ring(710, ring.addr + 0x10000, 4, 0x0007, h.rng)
    h.configure(fresh)
    await h.run_until(lambda: not h.ring_cfgs, 100, "ring configuration")
    h.post(710, [1, 4, 2, 1, 3])
    await h.drain()
    check(fresh.streams == 5 and fresh.records == 0, "QP 710 after its ring configuration")
    await h.check_idle()


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_error_flush_clamp_wrap(dut):
    """Flush records clamp opcode and slot count, across the ring end and the 16-bit index wrap."""
    h = await start(dut, 1414, latency=(2, 25), rec_ready_rate=0.4)
    ring = h.add_ring(720, 4, 0xFFF6, offset=0x500)
    await h.run_until(lambda: not h.ring_cfgs, 100, "ring configuration")

    # in flush mode from the start, with nothing to refetch
    h.flush(720, ring.pi, [], FLUSH_ERROR)
    await h.run_until(lambda: h.flush_request is None, 200, "error flush")
    fetches = len(h.ar_log)
    for _ in range(50):
        await h.step()
    check(len(h.ar_log) == fetches, "fetch after an error flush with nothing posted")

    stored = [(1, 0), (4, 5), (4, 255), (2, 2), (1, 1), (3, 3), (4, 4), (4, 9)]
    opcodes = [0, 1, 2, 3, 255, 0x81, 0x10, 2]
    posted = 0
    for round_number in range(12):
        for k in range(h.rng.randint(1, 3)):
            count, stored_count = stored[(round_number * 3 + k) % len(stored)]
            if ring.room() < count:
                break
            ring.post(count, stored_count, opcodes[(round_number + k) % len(opcodes)])
            posted += 1
        h.ring_doorbell(720)
        await h.run_until(lambda: len(ring.posted) == 0, 4000, "records")
    check(ring.records == posted, f"{ring.records} records for {posted} WQEs")
    check(((ring.pi - 0xFFF6) & IDX_MASK) > 16, "the ring did not wrap")
    ops = {record[4] for record in h.records}
    sizes = {record[3] for record in h.records}
    check(ops == {0, 1, 2} and sizes == {1, 2, 3, 4}, f"opcodes {ops}, sizes {sizes}")
    await h.check_idle()


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_reset_then_configure(dut):
    """A reset flush stops fetching, doorbells around it are ignored, and a ring configuration restarts."""
    h = await start(dut, 1515, latency=(20, 60), check_reserve=False)
    ring = h.add_ring(730, 5, 0x7FF0)
    other = h.add_ring(731, 5, 0x10)
    await h.run_until(lambda: not h.ring_cfgs, 100, "ring configuration")
    h.post(730, [2, 1, 4, 1, 3, 1])
    h.post(731, [1, 1, 2, 4])
    await h.run_until(lambda: ring.streams >= 1, 4000, "first WQE")
    await settle_held(h, 730)
    h.post(730, [2, 2])
    await h.run_until(lambda: any(b["ring"] is ring for b in h.bursts), 2000, "fetch in flight")

    # one doorbell races the flush, another comes in the first cycle after it
    first_cycle = []

    def doorbell_after():
        ring.post(1)
        h.doorbells.appendleft((730, ring.pi))
        first_cycle.append(h.cycle + 1)

    h.after_flush = doorbell_after
    h.flush(730, ring.release_index, [], FLUSH_RESET)
    ring.post(1)
    h.ring_doorbell(730)
    await h.run_until(lambda: h.flush_request is None, 400, "reset flush")
    h.after_flush = None
    await h.run_until(lambda: not h.doorbells, 100, "doorbells")
    check(h.db_taken.get(730, -1) >= first_cycle[0], "doorbell after the reset not taken")
    for _ in range(400):
        await h.step()
    check(all(qpn != 730 for qpn in h.has_work), "QP in reset has work")

    # stale data has returned, the QP holds nothing until its ring is written again
    h.stale_slots = sum(len(b["slots"]) for b in h.bursts if b["ring"] is ring)
    check(h.stale_slots == 0, "stale fetches still in flight")
    h.retired.append(ring)
    fresh = Ring(730, ring.addr, 5, 0x0123, h.rng)
    h.configure(fresh)
    await h.run_until(lambda: not h.ring_cfgs, 100, "ring configuration")
    h.blocked.discard(730)
    h.post(730, [4, 1, 2, 3, 1])
    await h.drain()
    check(fresh.streams == 5, f"QP 730 streamed {fresh.streams} WQEs after the reset")
    check(other.streams == 4, "other QP disturbed")
    await h.check_idle()


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_reset_voids_offered_record(dut):
    """A reset while a flush record is held off keeps the record and frees every slot."""
    h = await start(dut, 1616, latency=(2, 10), check_reserve=False)
    ring = h.add_ring(740, 5, 0x0100)
    await h.run_until(lambda: not h.ring_cfgs, 100, "ring configuration")
    h.flush(740, ring.pi, [], FLUSH_ERROR)
    await h.run_until(lambda: h.flush_request is None, 200, "error flush")
    h.rec_hold = True
    h.post(740, [2, 1, 3, 4])
    await h.run_until(lambda: dut.flush_rec_valid.value == 1 and not h.bursts, 2000, "record offered")
    head = ring.posted[0]

    h.flush(740, ring.release_index, [], FLUSH_RESET)
    await h.run_until(lambda: h.flush_request is None, 200, "reset flush")
    check(dut.flush_rec_valid.value == 1, "offered record withdrawn")

    # the offered record still goes out, for the WQE that was at the head
    h.rec_hold = False
    await h.run_until(lambda: h.void_records == 1, 200, "offered record")
    for _ in range(200):
        await h.step()
    check(len(h.records) == 1, f"{len(h.records)} records after the reset")
    check(h.records[0][2] == head.index, "offered record is not the head WQE")
    await h.check_idle()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_refetch_races_doorbells(dut):
    """Rewinds and a final error flush while doorbells keep posting across the ring and index wrap."""
    h = await start(dut, 1717, latency=(1, 20), release_delay=(0, 3), check_reserve=False, rec_ready_rate=0.6)
    ring = h.add_ring(750, 4, 0xFFF1, offset=0x300)
    other = h.add_ring(751, 6, 0x1000)
    await h.run_until(lambda: not h.ring_cfgs, 100, "ring configuration")
    target = 260
    posted = 0
    rewinds = 0

    def feed():
        nonlocal posted
        if posted < target and ring.room() >= 4 and h.rng.random() < 0.3:
            ring.post(h.rng.choice([1, 1, 2, 3, 4]))
            posted += 1
            h.ring_doorbell(750)
        if other.room() >= 4 and h.rng.random() < 0.05:
            h.post(751, [h.rng.randint(1, 4)])

    async def step_fed(cycles):
        for _ in range(cycles):
            feed()
            await h.step()

    while posted < target * 3 // 4:
        await step_fed(h.rng.randint(20, 120))
        if not ring.posted:
            continue
        h.blocked.add(750)
        for _ in range(4000):
            if 750 not in h.busy and all(q != 750 for _, q in h.releases) and 750 not in h.streaming:
                break
            await step_fed(1)
        if ring.posted:
            h.flush(750, ring.posted[0].index, list(ring.posted))
            for _ in range(400):
                if h.flush_request is None:
                    break
                await step_fed(1)
            check(h.flush_request is None, "rewind not applied")
            rewinds += 1
        h.blocked.discard(750)

    # error flush, then the rest of the postings flush in order
    await settle_held(h, 750)
    streamed = ring.streams
    h.flush(750, ring.posted[0].index if ring.posted else ring.pi, list(ring.posted), FLUSH_ERROR)
    while h.flush_request is not None:
        await step_fed(1)
    while posted < target:
        await step_fed(1)
    await h.drain()
    check(ring.streams + ring.records == posted, f"{ring.streams} streamed and {ring.records} flushed of {posted}")
    check(ring.streams == streamed, "QP streamed in flush mode")
    check(rewinds >= 5, f"only {rewinds} rewinds")
    check(((ring.pi - 0xFFF1) & IDX_MASK) > 0x0F, "the 16-bit index did not wrap")
    await h.check_idle()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_rnr_wait_fetches_nothing(dut):
    """A QP blocked for an RNR wait holds no slots and fetches nothing until the block clears, then refetches
    from the rewound index with the doorbells rung meanwhile; an error flush in the wait still flushes."""
    h = await start(dut, 1919, latency=(5, 30), check_reserve=False)
    ring = h.add_ring(770, 6, 0xFFF8)
    other = h.add_ring(771, 6, 0x100)
    await h.run_until(lambda: not h.ring_cfgs, 100, "ring configuration")
    h.post(770, [4, 4, 4, 4, 4, 4])
    await h.run_until(lambda: ring.streams >= 1, 4000, "first WQE")

    # the RNR NAK blocks the QP, then rewinds it to its oldest posted WQE
    h.blocked.add(770)
    h.set_rtx_block(770, True)
    await h.run_until(lambda: 770 not in h.busy and all(q != 770 for _, q in h.releases) and 770 not in h.streaming,
                      4000, "QP idle")
    streamed = ring.streams
    rewind = ring.posted[0].index
    waiting = len(ring.posted)
    h.flush(770, rewind, list(ring.posted))
    await h.run_until(lambda: h.flush_request is None, 400, "rewind")
    fetches = len(h.ar_log)

    # a doorbell in the wait, while another QP takes the whole buffer
    h.post(770, [2, 2])
    h.post(771, [4] * 12)
    await h.run_until(lambda: other.streams >= 12 and not h.releases, 40000, "other QP")
    for _ in range(300):
        await h.step()
    check(all(entry[1] != 770 for entry in h.ar_log[fetches:]), "QP fetched WQEs in its RNR wait")
    check(int(dut.u_slots.free_count.value) == SLOTS,
          f"{SLOTS - int(dut.u_slots.free_count.value)} slots held in the RNR wait")

    # the delay ends
    h.set_rtx_block(770, False)
    h.blocked.discard(770)
    await h.run_until(lambda: any(entry[1] == 770 for entry in h.ar_log[fetches:]), 400, "refetch after the wait")
    first = next(entry for entry in h.ar_log[fetches:] if entry[1] == 770)
    check(first[2] == ring.addr + (rewind % ring.size) * SLOT_BYTES, "refetch does not start at the rewound WQE")
    await h.drain()
    check(ring.streams == streamed + waiting + 2, f"QP 770 streamed {ring.streams} WQEs")

    # an error move in an RNR wait still turns every WQE into a flush record
    h.post(770, [3, 3, 3])
    await h.run_until(lambda: ring.streams > streamed + waiting + 2, 4000, "WQE before the error")
    h.blocked.add(770)
    h.set_rtx_block(770, True)
    await h.run_until(lambda: 770 not in h.busy and all(q != 770 for _, q in h.releases) and 770 not in h.streaming,
                      4000, "QP idle")
    h.flush(770, ring.posted[0].index if ring.posted else ring.pi, list(ring.posted), FLUSH_ERROR)
    await h.run_until(lambda: h.flush_request is None, 400, "error flush")
    h.post(770, [1, 2])
    await h.drain()
    check(ring.records >= 2, f"only {ring.records} flush records in the RNR wait")
    await h.check_idle()


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_flush_meets_record_release(dut):
    """A second error flush lands at every cycle around the acceptance of an offered flush record."""
    h = await start(dut, 1818, latency=(2, 8), check_reserve=False)
    ring = h.add_ring(760, 5, 0xFFFA)
    await h.run_until(lambda: not h.ring_cfgs, 100, "ring configuration")
    h.flush(760, ring.pi, [], FLUSH_ERROR)
    await h.run_until(lambda: h.flush_request is None, 200, "error flush")
    for delta in range(-8, 9):
        h.rec_hold = True
        h.post(760, [h.rng.randint(1, 4) for _ in range(3)])
        await h.run_until(lambda: dut.flush_rec_valid.value == 1 and not h.bursts, 2000, "record offered")
        for _ in range(10):
            await h.step()
        wqes = list(ring.posted)
        records = len(h.records)
        for step in range(24):
            if step == 10:
                h.rec_hold = False
            if step == 10 + delta:
                h.flush(760, wqes[0].index, wqes, FLUSH_ERROR)
            await h.step()
        await h.run_until(lambda: h.flush_request is None, 200, "second error flush")
        check(len(h.records) > records, f"delta {delta}: offered record not delivered")
        await h.drain()
        await h.check_idle()
    check(h.void_records >= 3, f"only {h.void_records} records met a flush before their acceptance")
    check(h.events.get("voided releases", 0) >= 1, "no flush landed between a record and its release")
