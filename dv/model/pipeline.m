-- =============================================================================
-- pipeline.m : issue pipeline, holds and recovery, cycle by cycle
-- =============================================================================

-- One "clock" rule is one cycle of every unit. Units talk through one-cycle
-- channel registers, which the clock reads at the start and rewrites. The
-- network, the host and software are rules that fire between clocks.
--
-- The send state is the stream position of the next packet, without PSN
-- wrap, which requester.m covers. The payload path, the header builder and
-- the closer are left out: a packet leaves at check-in, and check-in never
-- waits for them. A check-in write reaches the context RAM a fixed time
-- late, standing for port contention, and the tracking pool never runs out.
-- Timeouts and RNR NAKs act like a sequence NAK here.

-- =============================================================================
-- Sizes
-- =============================================================================

const
  NQP        : 2;    -- queue pairs
  NW         : 2;    -- WQEs posted on QP 0, QP 1 posts one
  NPOS       : 4;    -- stream positions on QP 0
  MAXN       : 2;    -- PSNs one packet or Read request takes
  CREDITS    : 3;    -- PSN credits
  EVENTS     : 2;    -- NAKs, fatal NAKs and error commands per run
  GRANTS     : 2;    -- grant FIFO depth
  RECORDS    : 2;    -- issue record FIFO depth
  ACKS       : 2;    -- ACK record FIFO depth
  WRITE_LAG  : 6;    -- cycles a check-in write waits for the RAM port
  RTX_BOUND  : 18;   -- cycles from a retransmit hold to its acknowledgement
  REGS_BOUND : 14;   -- the same for a register hold

-- =============================================================================
-- Types
-- =============================================================================

type
  qp_t     : 0..NQP-1;
  wqe_t    : 0..NW-1;
  widx_t   : 0..NW;
  pos_t    : 0..NPOS;
  n_t      : 0..MAXN;
  credit_t : 0..CREDITS;
  owner_t  : enum { OWN_RTX, OWN_REGS };
  op_t     : enum { OP_SEND, OP_READ };

  grant_kind_t : enum { G_PACKET, G_HOLD_ACK };

  grant_t : record
    kind : grant_kind_t;
    q    : qp_t;
  end;

  -- one packet or hold acknowledgement in a segmenter stage
  slot_t : record
    full    : boolean;
    kind    : grant_kind_t;
    q       : qp_t;
    pos     : pos_t;
    credits : n_t;
    asked   : boolean;
    ready   : boolean;
  end;

  rec_kind_t : enum { R_MESSAGE, R_READ, R_HOLD_ACK };

  rec_t : record
    kind  : rec_kind_t;
    q     : qp_t;
    wqe   : wqe_t;
    first : pos_t;
    last  : pos_t;
    done  : boolean;
  end;

  ack_kind_t : enum { A_ACK, A_NAK, A_FATAL };

  ack_t : record
    kind : ack_kind_t;
    q    : qp_t;
    p    : pos_t;
  end;

  entry_t : record
    wqe   : wqe_t;
    first : pos_t;
    last  : pos_t;
    done  : boolean;
  end;

  job_kind_t : enum { J_REWIND, J_ERROR };

  regs_state_t : enum { RG_IDLE, RG_WAIT, RG_WRITE, RG_RELEASE };

  -- one-cycle channel registers
  chan_t : record
    release      : boolean;
    release_q    : qp_t;
    work         : boolean;
    work_q       : qp_t;
    work_has     : boolean;
    work_clear   : boolean;
    checkin      : boolean;
    checkin_q    : qp_t;
    hold         : array [owner_t] of boolean;
    hold_q       : array [owner_t] of qp_t;
    hold_set     : array [owner_t] of boolean;
    block        : boolean;
    block_q      : qp_t;
    credit       : credit_t;
    cred_req     : boolean;
    cred_want    : n_t;
    cred_rsp     : boolean;
    cred_got     : n_t;
    flush        : boolean;
    flush_q      : qp_t;
    flush_wqe    : widx_t;
    flush_error  : boolean;
    flushed      : boolean;
    flushed_q    : qp_t;
    flushed_wqe  : wqe_t;
    flush_done   : boolean;
    regs_ack     : boolean;
    regs_ack_q   : qp_t;
    to_error     : boolean;
    to_error_q   : qp_t;
  end;

var
  -- scheduler
  has_work   : array [qp_t] of boolean;
  busy       : array [qp_t] of boolean;
  blocked    : array [qp_t] of boolean;
  held       : array [owner_t] of array [qp_t] of boolean;
  ack_due    : array [owner_t] of array [qp_t] of boolean;
  pick_valid : boolean;
  pick_q     : qp_t;
  free       : credit_t;
  cred_busy  : boolean;
  cred_want  : n_t;
  grants     : array [0..GRANTS-1] of grant_t;
  ngrants    : 0..GRANTS;

  -- segmenter stages
  checkout   : slot_t;
  decide     : slot_t;
  walk       : slot_t;

  -- QP context
  ram        : array [qp_t] of pos_t;
  buffer     : array [qp_t] of boolean;        -- checkout entry valid
  buffer_pos : array [qp_t] of pos_t;
  writing    : array [qp_t] of 0..WRITE_LAG;   -- cycles until the RAM write
  out        : array [qp_t] of boolean;        -- checked out, not checked in
  qp_error   : array [qp_t] of boolean;

  -- prefetch
  head       : array [qp_t] of widx_t;
  releasing  : array [qp_t] of 0..2;           -- cycles until a release lands
  fetched    : array [qp_t] of boolean;
  flushing   : array [qp_t] of boolean;
  flush_req  : boolean;
  flush_q    : qp_t;
  flush_wqe  : widx_t;
  flush_err  : boolean;

  -- retransmit
  records    : array [0..RECORDS-1] of rec_t;
  nrecords   : 0..RECORDS;
  acks       : array [0..ACKS-1] of ack_t;
  nacks      : 0..ACKS;
  una        : array [qp_t] of pos_t;
  entries    : array [qp_t] of array [0..NW-1] of entry_t;
  nentries   : array [qp_t] of 0..NW;
  done_wqe   : array [qp_t] of widx_t;
  rtx_error  : array [qp_t] of boolean;
  error_cmd  : array [qp_t] of boolean;
  job        : boolean;
  job_q      : qp_t;
  job_kind   : job_kind_t;
  job_p      : pos_t;
  job_flush  : boolean;                        -- waiting for the flush

  -- registers
  regs       : regs_state_t;
  regs_q     : qp_t;

  chan       : chan_t;

  -- checks
  state_seen : array [qp_t] of pos_t;          -- send state as last written
  wire       : array [qp_t] of pos_t;          -- next position on the wire
  granted    : array [owner_t] of array [qp_t] of boolean;
  waited     : 0..RTX_BOUND+1;
  regs_wait  : 0..REGS_BOUND+1;
  events     : 0..EVENTS;

-- =============================================================================
-- Workload
-- =============================================================================

-- QP 0 posts a 2-packet Send and then a 2-response Read, QP 1 one Send.

function posted(q: qp_t): widx_t;
begin
  if q = 0 then return 2; end;
  return 1;
end;

function op(q: qp_t; w: wqe_t): op_t;
begin
  if q = 0 & w = 1 then return OP_READ; end;
  return OP_SEND;
end;

function len(q: qp_t; w: wqe_t): n_t;
begin
  if q = 0 then return 2; end;
  return 1;
end;

function base(q: qp_t; w: widx_t): pos_t;
var total: pos_t;
begin
  total := 0;
  for i: wqe_t do
    if i < w then total := total + len(q, i); end;
  end;
  return total;
end;

function total(q: qp_t): pos_t;
begin
  return base(q, posted(q));
end;

-- WQE holding a stream position
function wqe_at(q: qp_t; p: pos_t): widx_t;
begin
  for w: wqe_t do
    if w < posted(q) & p < base(q, w) + len(q, w) then return w; end;
  end;
  return posted(q);
end;

-- =============================================================================
-- QP context
-- =============================================================================

-- A checked-out QP keeps its buffer entry until its write reaches the RAM,
-- and every read of it is served from the entry.

function context(q: qp_t): pos_t;
begin
  if buffer[q] then return buffer_pos[q]; end;
  return ram[q];
end;

procedure context_write(q: qp_t; p: pos_t);
begin
  if buffer[q] then
    buffer_pos[q] := p;
  else
    ram[q] := p;
  end;
  state_seen[q] := p;
end;

-- =============================================================================
-- Retransmit
-- =============================================================================

procedure complete(q: qp_t; w: wqe_t; success: boolean);
begin
  assert w = done_wqe[q] "completion out of order or repeated";
  if success then
    assert una[q] >= base(q, w) + len(q, w) "completion before the last PSN is acknowledged";
  end;
  done_wqe[q] := done_wqe[q] + 1;
end;

procedure retire(q: qp_t);
var more: boolean;
begin
  more := true;
  while more & nentries[q] > 0 do
    if entries[q][0].done & entries[q][0].last < una[q] then
      complete(q, entries[q][0].wqe, true);
      for i := 0 to NW - 2 do
        if i + 1 < nentries[q] then entries[q][i] := entries[q][i + 1]; end;
      end;
      nentries[q] := nentries[q] - 1;
      undefine entries[q][nentries[q]];
    else
      more := false;
    end;
  end;
end;

procedure ack_before(q: qp_t; p: pos_t);
begin
  assert p <= context(q) "acknowledged a PSN that was not sent";
  chan.credit := chan.credit + p - una[q];
  una[q] := p;
  retire(q);
end;

procedure apply_record(m: rec_t);
begin
  alias q: m.q do
    assert !rtx_error[q] "issue record after the error move";
    switch m.kind
    case R_MESSAGE:
      assert nentries[q] < NW "tracking list overflow";
      entries[q][nentries[q]].wqe := m.wqe;
      entries[q][nentries[q]].first := m.first;
      entries[q][nentries[q]].last := m.last;
      entries[q][nentries[q]].done := m.done;
      nentries[q] := nentries[q] + 1;
    case R_READ:
      alias t: entries[q][nentries[q] - 1] do
        assert t.wqe = m.wqe "Read extension of another message";
        t.last := m.last;
        t.done := m.done;
      end;
    case R_HOLD_ACK:
      assert job & job_q = q "hold acknowledgement nobody waits for";
    endswitch;
  end;
end;

procedure pop_record();
begin
  for i := 0 to RECORDS - 2 do
    if i + 1 < nrecords then records[i] := records[i + 1]; end;
  end;
  nrecords := nrecords - 1;
  undefine records[nrecords];
end;

procedure pop_ack();
begin
  for i: 0..ACKS-1 do
    if i + 1 < nacks then acks[i] := acks[i + 1]; end;
  end;
  nacks := nacks - 1;
  undefine acks[nacks];
end;

procedure start_job(q: qp_t; k: job_kind_t; p: pos_t);
begin
  job := true;
  job_q := q;
  job_kind := k;
  job_p := p;
  waited := 0;
  chan.hold[OWN_RTX] := true;
  chan.hold_q[OWN_RTX] := q;
  chan.hold_set[OWN_RTX] := true;
end;

procedure end_job();
begin
  chan.hold[OWN_RTX] := true;
  chan.hold_q[OWN_RTX] := job_q;
  chan.hold_set[OWN_RTX] := false;
  job := false;
  job_flush := false;
  undefine job_q;
  undefine job_kind;
  undefine job_p;
  waited := 0;
end;

-- The QP is held and every issue record before the acknowledgement is in.
procedure run_job();
var live: pos_t;
var w: widx_t;
var keep: 0..NW;
begin
  alias q: job_q do
    live := context(q);
    if job_kind = J_REWIND then
      chan.credit := chan.credit + live - job_p;
      context_write(q, job_p);
      keep := 0;
      for i := 0 to NW - 1 do
        if i < nentries[q] then
          if entries[q][i].first < job_p then keep := i + 1; end;
        end;
      end;
      for i := 0 to NW - 1 do
        if i >= keep then undefine entries[q][i]; end;
      end;
      nentries[q] := keep;
      if keep > 0 then
        alias e: entries[q][keep - 1] do
          if op(q, e.wqe) = OP_READ & e.last >= job_p then
            e.last := job_p - 1;
            e.done := false;
          end;
        end;
      end;
      w := wqe_at(q, job_p);
      wire[q] := job_p;
      chan.flush := true;
      chan.flush_q := q;
      chan.flush_wqe := w;
      chan.flush_error := false;

      -- The hold stays until the prefetch unit has cleared has-work, or a
      -- grant could pair the rewound send state with the old head WQE.
      job_flush := true;
    else
      chan.credit := chan.credit + live - una[q];
      una[q] := live;
      nentries[q] := 0;
      undefine entries[q];
      rtx_error[q] := true;
      qp_error[q] := true;
      chan.block := true;
      chan.block_q := q;
      chan.flush := true;
      chan.flush_q := q;
      chan.flush_wqe := done_wqe[q];
      chan.flush_error := true;

      -- blocked in the same cycle, so the release needs no flush wait
      end_job();
    end;
  end;
end;

-- The window and the clamp at the live PSN stand for the rules that
-- requester.m checks. Records from before a rewind fall outside them.
procedure take_ack(m: ack_t);
begin
  alias q: m.q do
    if rtx_error[q] then return; end;
    if m.p < una[q] | m.p >= context(q) then return; end;
    switch m.kind
    case A_ACK:
      ack_before(q, m.p + 1);
    case A_NAK:
      ack_before(q, m.p);
      start_job(q, J_REWIND, m.p);
    case A_FATAL:
      ack_before(q, m.p);
      start_job(q, J_ERROR, m.p);
    endswitch;
  end;
end;

-- one record per cycle: configuration, then issue records, then ACKs
procedure rtx_cycle(c: chan_t);
var m: rec_t;
var a: ack_t;
var started: boolean;
begin
  if c.flushed then complete(c.flushed_q, c.flushed_wqe, false); end;
  if c.to_error then error_cmd[c.to_error_q] := true; end;

  if job & job_flush then
    if c.flush_done then end_job(); end;
    return;
  end;

  if job then
    waited := waited + 1;
    assert waited <= RTX_BOUND "retransmit hold not acknowledged within the bound";
    if nrecords > 0 then
      m := records[0];
      pop_record();
      apply_record(m);
      cover "issue record drained during a hold" m.kind != R_HOLD_ACK;
      if m.kind = R_HOLD_ACK then run_job(); end;
    end;
    return;
  end;

  started := false;
  for q: qp_t do
    if !started & error_cmd[q] then
      error_cmd[q] := false;
      started := true;
      if !rtx_error[q] then start_job(q, J_ERROR, una[q]); end;
    end;
  end;
  if started then return; end;

  if nrecords > 0 then
    m := records[0];
    pop_record();
    apply_record(m);
  elsif nacks > 0 then
    a := acks[0];
    pop_ack();
    take_ack(a);
  end;
end;

-- =============================================================================
-- Prefetch
-- =============================================================================

procedure prefetch_cycle(c: chan_t);
begin
  -- a release frees the slots and advances the head two cycles later
  for q: qp_t do
    if releasing[q] = 1 & !chan.work then
      assert !flushing[q] "release of a flushed QP";
      head[q] := head[q] + 1;
      releasing[q] := 0;
      chan.work := true;
      chan.work_q := q;
      chan.work_has := head[q] < posted(q);
      chan.work_clear := true;
    elsif releasing[q] = 2 then
      releasing[q] := 1;
    end;
  end;
  if c.release then
    assert releasing[c.release_q] = 0 "second release before the first is applied";
    releasing[c.release_q] := 2;
  end;

  -- a flush waits while the work update channel is taken
  if c.flush then
    assert !flush_req "second flush before the first is applied";
    flush_req := true;
    flush_q := c.flush_q;
    flush_wqe := c.flush_wqe;
    flush_err := c.flush_error;
  end;
  cover "flush waits for the work update channel" flush_req & chan.work;
  if flush_req & !chan.work then
    head[flush_q] := flush_wqe;
    fetched[flush_q] := false;
    flushing[flush_q] := flush_err;
    chan.work := true;
    chan.work_q := flush_q;
    chan.work_has := false;
    chan.work_clear := false;
    chan.flush_done := true;
    flush_req := false;
    undefine flush_q;
    undefine flush_wqe;
    undefine flush_err;
  end;

  -- flush mode: every WQE from the oldest uncompleted one becomes a record
  for q: qp_t do
    if flushing[q] & head[q] < posted(q) & !chan.flushed then
      cover "flush record" true;
      chan.flushed := true;
      chan.flushed_q := q;
      chan.flushed_wqe := head[q];
      head[q] := head[q] + 1;
    end;
  end;
end;

-- =============================================================================
-- Segmenter
-- =============================================================================

procedure empty_slot(var s: slot_t);
begin
  undefine s;
  s.full := false;
end;

procedure walk_cycle(c: chan_t);
var n: n_t;
var w: wqe_t;
var ofs: pos_t;
begin
  if !walk.full then return; end;
  alias q: walk.q do
    if walk.kind = G_HOLD_ACK then
      if nrecords = RECORDS then return; end;
      records[nrecords].kind := R_HOLD_ACK;
      records[nrecords].q := q;
      nrecords := nrecords + 1;
    else
      w := wqe_at(q, walk.pos);
      ofs := walk.pos - base(q, w);
      n := walk.credits;

      -- the issue record must fit before the packet goes
      if ofs = 0 | op(q, w) = OP_READ then
        if nrecords = RECORDS then return; end;
        if ofs = 0 then
          records[nrecords].kind := R_MESSAGE;
        else
          records[nrecords].kind := R_READ;
        end;
        records[nrecords].q := q;
        records[nrecords].wqe := w;
        records[nrecords].first := walk.pos;
        if op(q, w) = OP_READ then
          records[nrecords].last := walk.pos + n - 1;
          records[nrecords].done := ofs + n = len(q, w);
        else
          records[nrecords].last := base(q, w) + len(q, w) - 1;
          records[nrecords].done := true;
        end;
        nrecords := nrecords + 1;
      end;

      assert walk.pos = wire[q] "packet out of PSN order";
      wire[q] := walk.pos + n;

      -- check-in
      assert buffer[q] "check-in without a checkout entry";
      context_write(q, walk.pos + n);
      writing[q] := WRITE_LAG;
      out[q] := false;
      if ofs + n = len(q, w) then
        chan.release := true;
        chan.release_q := q;
      else
        chan.checkin := true;
        chan.checkin_q := q;
      end;
    end;
  end;
  empty_slot(walk);
end;

procedure decide_cycle(c: chan_t);
var w: wqe_t;
var want: n_t;
begin
  if !decide.full then return; end;
  if decide.kind = G_PACKET & !decide.ready then
    alias q: decide.q do
      w := wqe_at(q, decide.pos);
      if op(q, w) = OP_READ & !decide.asked then
        want := len(q, w) - (decide.pos - base(q, w)) - 1;
        decide.asked := true;
        if want = 0 then
          decide.ready := true;
        else
          chan.cred_req := true;
          chan.cred_want := want;
        end;
      elsif op(q, w) = OP_READ then
        if c.cred_rsp then
          decide.credits := decide.credits + c.cred_got;
          decide.ready := true;
        end;
      else
        decide.ready := true;
      end;
    end;
  end;
  if decide.kind = G_HOLD_ACK then decide.ready := true; end;
  if decide.ready & !walk.full then
    walk := decide;
    empty_slot(decide);
  end;
end;

procedure checkout_cycle();
begin
  -- context read and head WQE, checked against what was last written
  if checkout.full & !decide.full then
    decide := checkout;
    decide.ready := false;
    decide.asked := false;
    empty_slot(checkout);
  end;
  if !checkout.full & ngrants > 0 then
    checkout.full := true;
    checkout.kind := grants[0].kind;
    checkout.q := grants[0].q;
    checkout.credits := 0;
    checkout.asked := false;
    checkout.ready := false;
    for i := 0 to GRANTS - 2 do
      if i + 1 < ngrants then grants[i] := grants[i + 1]; end;
    end;
    ngrants := ngrants - 1;
    undefine grants[ngrants];
    if checkout.kind = G_PACKET then
      alias q: checkout.q do
        cover "context read from the checkout buffer" writing[q] > 0;
        assert !qp_error[q] "packet granted to a QP in error";
        checkout.pos := context(q);
        checkout.credits := 1;
        buffer_pos[q] := context(q);
        buffer[q] := true;
        out[q] := true;
        assert checkout.pos = state_seen[q] "send state is not the last one written";
        assert checkout.pos < total(q) "grant with no WQE left";
        assert fetched[q] & head[q] = wqe_at(q, checkout.pos) "head WQE does not match the send state";
      end;
    else
      undefine checkout.pos;
    end;
  end;
end;

-- A check-in write reaches the RAM WRITE_LAG cycles later, which is longer
-- than the shortest time to the next checkout of the same QP.
procedure context_cycle();
begin
  for q: qp_t do
    if writing[q] = 1 then
      ram[q] := buffer_pos[q];
      if !out[q] then
        buffer[q] := false;
        undefine buffer_pos[q];
      end;
    end;
    if writing[q] > 0 then writing[q] := writing[q] - 1; end;
  end;
end;

-- =============================================================================
-- Scheduler
-- =============================================================================

function held_any(q: qp_t): boolean;
begin
  return held[OWN_RTX][q] | held[OWN_REGS][q];
end;

function eligible(q: qp_t): boolean;
begin
  return has_work[q] & !held_any(q) & !blocked[q] & !busy[q];
end;

procedure push_grant(k: grant_kind_t; q: qp_t);
begin
  grants[ngrants].kind := k;
  grants[ngrants].q := q;
  ngrants := ngrants + 1;
end;

procedure sched_cycle(c: chan_t; choice: qp_t);
var acked: boolean;
var next_valid: boolean;
var next_q: qp_t;
begin
  -- hold acknowledgements go ahead of packet grants
  acked := false;
  for q: qp_t do
    if !acked & ack_due[OWN_RTX][q] & !busy[q] & ngrants < GRANTS then
      push_grant(G_HOLD_ACK, q);
      ack_due[OWN_RTX][q] := false;
      granted[OWN_RTX][q] := true;
      acked := true;
    end;
    if ack_due[OWN_REGS][q] & !busy[q] & !chan.regs_ack then
      chan.regs_ack := true;
      chan.regs_ack_q := q;
      ack_due[OWN_REGS][q] := false;
      granted[OWN_REGS][q] := true;
    end;
  end;

  -- last picker stage: recheck, set busy, take a credit
  if pick_valid then
    cover "pick cancelled by a hold" held_any(pick_q);
    if eligible(pick_q) & free > 0 & !cred_busy & ngrants < GRANTS & !acked then
      assert !granted[OWN_RTX][pick_q] & !granted[OWN_REGS][pick_q] "grant after a hold acknowledgement";
      push_grant(G_PACKET, pick_q);
      busy[pick_q] := true;
      free := free - 1;
    end;
  end;

  -- first picker stage, on this cycle's bitmaps
  next_valid := false;
  undefine next_q;
  if eligible(choice) then
    next_valid := true;
    next_q := choice;
  else
    for q: qp_t do
      if !next_valid & eligible(q) then
        next_valid := true;
        next_q := q;
      end;
    end;
  end;
  pick_valid := next_valid;
  if next_valid then pick_q := next_q; else undefine pick_q; end;

  -- credit answer two cycles after the request
  if cred_busy then
    chan.cred_rsp := true;
    cover "Read request cut by credits" cred_want > free;
    if cred_want > free then chan.cred_got := free; else chan.cred_got := cred_want; end;
    free := free - chan.cred_got;
    cred_busy := false;
    undefine cred_want;
  end;
  if c.cred_req then
    cred_busy := true;
    cred_want := c.cred_want;
  end;

  -- bitmap updates from last cycle's channels
  if c.work then
    has_work[c.work_q] := c.work_has;
    if c.work_clear then busy[c.work_q] := false; end;
  end;
  if c.checkin then busy[c.checkin_q] := false; end;
  cover "both owners hold one QP" exists q: qp_t do held[OWN_RTX][q] & held[OWN_REGS][q] end;
  cover "hold set in the cycle a grant sets busy" c.hold[OWN_RTX] & busy[c.hold_q[OWN_RTX]];
  for o: owner_t do
    if c.hold[o] then
      held[o][c.hold_q[o]] := c.hold_set[o];
      ack_due[o][c.hold_q[o]] := c.hold_set[o];
      if !c.hold_set[o] then granted[o][c.hold_q[o]] := false; end;
    end;
  end;
  if c.block then blocked[c.block_q] := true; end;
  free := free + c.credit;
end;

-- =============================================================================
-- Registers
-- =============================================================================

-- MODIFY to ERROR: hold, write the state, block, tell the retransmit unit,
-- release.
procedure regs_cycle(c: chan_t);
begin
  switch regs
  case RG_WAIT:
    regs_wait := regs_wait + 1;
    assert regs_wait <= REGS_BOUND "register hold not acknowledged within the bound";
    if c.regs_ack then
      regs_wait := 0;
      assert c.regs_ack_q = regs_q "register hold acknowledged for another QP";
      regs := RG_WRITE;
    end;
  case RG_WRITE:
    qp_error[regs_q] := true;
    blocked[regs_q] := true;
    chan.to_error := true;
    chan.to_error_q := regs_q;
    regs := RG_RELEASE;
  case RG_RELEASE:
    chan.hold[OWN_REGS] := true;
    chan.hold_q[OWN_REGS] := regs_q;
    chan.hold_set[OWN_REGS] := false;
    regs := RG_IDLE;
    undefine regs_q;
  else
  endswitch;
end;

-- =============================================================================
-- Start state
-- =============================================================================

procedure clear_chan();
begin
  undefine chan;
  chan.release := false;
  chan.work := false;
  chan.checkin := false;
  for o: owner_t do chan.hold[o] := false; end;
  chan.block := false;
  chan.credit := 0;
  chan.cred_req := false;
  chan.cred_rsp := false;
  chan.flush := false;
  chan.flushed := false;
  chan.flush_done := false;
  chan.regs_ack := false;
  chan.to_error := false;
end;

startstate
begin
  for q: qp_t do
    has_work[q] := true;
    busy[q] := false;
    blocked[q] := false;
    for o: owner_t do
      held[o][q] := false;
      ack_due[o][q] := false;
      granted[o][q] := false;
    end;
    ram[q] := 0;
    buffer[q] := false;
    undefine buffer_pos[q];
    writing[q] := 0;
    out[q] := false;
    qp_error[q] := false;
    head[q] := 0;
    releasing[q] := 0;
    fetched[q] := true;
    flushing[q] := false;
    una[q] := 0;
    undefine entries[q];
    nentries[q] := 0;
    done_wqe[q] := 0;
    rtx_error[q] := false;
    error_cmd[q] := false;
    state_seen[q] := 0;
    wire[q] := 0;
  end;
  pick_valid := false;
  undefine pick_q;
  free := CREDITS;
  cred_busy := false;
  undefine cred_want;
  undefine grants;
  ngrants := 0;
  empty_slot(checkout);
  empty_slot(decide);
  empty_slot(walk);
  undefine records;
  nrecords := 0;
  undefine acks;
  nacks := 0;
  job := false;
  job_flush := false;
  undefine job_q;
  undefine job_kind;
  undefine job_p;
  regs := RG_IDLE;
  undefine regs_q;
  flush_req := false;
  undefine flush_q;
  undefine flush_wqe;
  undefine flush_err;
  clear_chan();
  waited := 0;
  regs_wait := 0;
  events := 0;
end;

-- =============================================================================
-- Clock
-- =============================================================================

-- choice steers the first picker stage when both QPs are eligible
ruleset choice: qp_t do
  rule "clock"
    true
  ==>
  var c: chan_t;
  begin
    c := chan;
    clear_chan();
    context_cycle();
    rtx_cycle(c);
    prefetch_cycle(c);
    walk_cycle(c);
    decide_cycle(c);
    checkout_cycle();
    sched_cycle(c, choice);
    regs_cycle(c);
  end;
endruleset;

-- =============================================================================
-- Environment
-- =============================================================================

ruleset q: qp_t do

  -- coalesced ACK of everything on the wire
  rule "ACK"
    nacks < ACKS & una[q] < wire[q] & !rtx_error[q]
  ==>
  begin
    acks[nacks].kind := A_ACK;
    acks[nacks].q := q;
    acks[nacks].p := wire[q] - 1;
    nacks := nacks + 1;
  end;

  -- sequence NAK at the oldest or the newest PSN on the wire
  rule "NAK oldest"
    nacks < ACKS & una[q] < wire[q] & !rtx_error[q] & events < EVENTS
  ==>
  begin
    events := events + 1;
    acks[nacks].kind := A_NAK;
    acks[nacks].q := q;
    acks[nacks].p := una[q];
    nacks := nacks + 1;
  end;

  rule "NAK newest"
    nacks < ACKS & una[q] + 1 < wire[q] & !rtx_error[q] & events < EVENTS
  ==>
  begin
    events := events + 1;
    acks[nacks].kind := A_NAK;
    acks[nacks].q := q;
    acks[nacks].p := wire[q] - 1;
    nacks := nacks + 1;
  end;

  rule "fatal NAK"
    nacks < ACKS & una[q] < wire[q] & !rtx_error[q] & events < EVENTS
  ==>
  begin
    events := events + 1;
    acks[nacks].kind := A_FATAL;
    acks[nacks].q := q;
    acks[nacks].p := una[q];
    nacks := nacks + 1;
  end;

  rule "MODIFY to ERROR"
    regs = RG_IDLE & !qp_error[q] & events < EVENTS & !chan.hold[OWN_REGS]
  ==>
  begin
    events := events + 1;
    regs := RG_WAIT;
    regs_q := q;
    chan.hold[OWN_REGS] := true;
    chan.hold_q[OWN_REGS] := q;
    chan.hold_set[OWN_REGS] := true;
  end;

  -- refetch after a flush
  rule "WQE fetch returns"
    !fetched[q] & !flushing[q] & !chan.work & !(flush_req & flush_q = q)
  ==>
  begin
    fetched[q] := true;
    if head[q] < posted(q) then
      chan.work := true;
      chan.work_q := q;
      chan.work_has := true;
      chan.work_clear := false;
    end;
  end;

endruleset;

-- =============================================================================
-- Properties
-- =============================================================================

function pipeline_credits(): credit_t;
var n: credit_t;
begin
  n := 0;
  if checkout.full then n := n + checkout.credits; end;
  if decide.full then n := n + decide.credits; end;
  if walk.full then n := n + walk.credits; end;
  for i: 0..GRANTS-1 do
    if i < ngrants then
      if grants[i].kind = G_PACKET then n := n + 1; end;
    end;
  end;
  if chan.cred_rsp then n := n + chan.cred_got; end;
  return n;
end;

invariant "credits conserved"
  free + chan.credit + pipeline_credits()
    + (context(0) - una[0]) + (context(1) - una[1]) = CREDITS;

function packets(q: qp_t): 0..GRANTS+3;
var n: 0..GRANTS+3;
begin
  n := 0;
  if checkout.full & checkout.q = q & checkout.kind = G_PACKET then n := n + 1; end;
  if decide.full & decide.q = q & decide.kind = G_PACKET then n := n + 1; end;
  if walk.full & walk.q = q & walk.kind = G_PACKET then n := n + 1; end;
  for i: 0..GRANTS-1 do
    if i < ngrants then
      if grants[i].kind = G_PACKET & grants[i].q = q then n := n + 1; end;
    end;
  end;
  return n;
end;

invariant "one packet per QP between grant and check-in"
  forall q: qp_t do packets(q) <= 1 & (packets(q) = 0 | busy[q]) end;

liveness "every WQE completes"
  forall q: qp_t do done_wqe[q] = posted(q) end;
