-- =============================================================================
-- pipeline.m : issue and record pipelines, holds and recovery
-- =============================================================================

-- One "clock" rule is one cycle of every unit. Units talk through one-cycle
-- channel registers, which the clock reads at the start and rewrites. The
-- network, the host and software are rules that fire between clocks.
--
-- The send state is the stream position of the next packet, without PSN
-- wrap, which requester.m covers. The payload path, the header builder and
-- the closer are left out: a packet leaves at check-in, and check-in never
-- waits for them. A check-in write reaches the context RAM a fixed time
-- late, standing for port contention. Timeouts and RNR NAKs act like a
-- sequence NAK here.

-- =============================================================================
-- Sizes
-- =============================================================================

const
  NQP        : 2;    -- queue pairs
  NW         : 2;    -- WQEs posted on QP 0, QP 1 posts one
  NPOS       : 3;    -- stream positions on QP 0
  MAXN       : 2;    -- PSNs one packet or Read request takes
  CREDITS    : 2;    -- PSN credits
  EVENTS     : 2;    -- NAKs, fatal NAKs and error commands per run
  GRANTS     : 2;    -- grant FIFO depth
  RECORDS    : 2;    -- issue record FIFO depth
  ACKS       : 2;    -- ACK record FIFO depth
  CONFIGS    : 2;    -- configuration record FIFO depth
  POOL       : 2;    -- tracking entries
  BOUND      : 2;    -- records the bound stage holds
  TURN_PICKS : 4;    -- issue records a waiting job lets pass
  WRITE_LAG  : 6;    -- cycles a check-in write waits for the RAM port
  RTX_BOUND  : 15;   -- cycles from a retransmit hold to its acknowledgement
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
  ptr_t    : scalarset(POOL);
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

  tag_t : 0..ACKS-1;

  ack_t : record
    kind   : ack_kind_t;
    q      : qp_t;
    p      : pos_t;
    tag    : tag_t;
    behind : 0..RECORDS+1;   -- issue records of its QP queued before it
  end;

  entry_t : record
    wqe   : wqe_t;
    first : pos_t;
    last  : pos_t;
    done  : boolean;
  end;

  -- retransmit QP table row
  row_t : record
    una        : pos_t;
    nxt        : pos_t;
    count      : 0..POOL;
    head       : ptr_t;
    tail       : ptr_t;
    tail_wqe   : wqe_t;
    tail_first : pos_t;
    failed     : boolean;
  end;

  job_t        : enum { J_ISSUE, J_ACK, J_FLUSH, J_RECOVER };
  source_t     : enum { SRC_NAK, SRC_CONFIG };
  hold_state_t : enum { H_NONE, H_WAIT, H_HELD };
  phase_t      : enum { W_DECIDE, W_WALK, W_STEPS, W_APPLY, W_RELEASE };

  -- one record in a stage of the record pipeline
  stage_t : record
    full   : boolean;
    job    : job_t;
    q      : qp_t;
    iss    : rec_t;
    ack    : ack_t;
    source : source_t;
    row    : row_t;      -- as read in P, or forwarded
    alloc  : ptr_t;      -- append or extend, the free head taken
    spare  : ptr_t;      -- its link, the next free head
    last   : boolean;    -- it took the last free entry
    wqe    : wqe_t;      -- flush record
  end;

  bound_t : array [0..BOUND-1] of stage_t;

  -- one entry read by the walk
  read_t : record
    valid : boolean;
    at    : ptr_t;
    entry : entry_t;
    link  : ptr_t;
  end;

  regs_state_t : enum { RG_IDLE, RG_WAIT, RG_WRITE, RG_APPLY, RG_RELEASE };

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
    flush_done   : boolean;
    regs_ack     : boolean;
    regs_ack_q   : qp_t;
    to_error     : boolean;
    to_error_q   : qp_t;
    cfg_applied  : boolean;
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

  -- retransmit input queues
  records    : array [0..RECORDS-1] of rec_t;
  nrecords   : 0..RECORDS;
  acks       : array [0..ACKS-1] of ack_t;
  nacks      : 0..ACKS;
  picked     : 0..ACKS;                        -- ACK records picked ahead
  nak_passed : boolean;                        -- head NAK waits for its hold
  configs    : array [0..CONFIGS-1] of qp_t;
  nconfigs   : 0..CONFIGS;
  flush_rec  : boolean;                        -- one flush record offered
  flush_rec_q   : qp_t;
  flush_rec_wqe : wqe_t;

  -- hold of the QP under recovery
  hold_state : hold_state_t;
  hold_q     : qp_t;
  hold_src   : source_t;

  -- QP table, tracking pool and links
  table      : array [qp_t] of row_t;
  pool       : array [ptr_t] of entry_t;
  link       : array [ptr_t] of ptr_t;
  free_head  : ptr_t;
  free_count : 0..POOL;
  done_wqe   : array [qp_t] of widx_t;

  free_tail  : ptr_t;
  turn       : 0..TURN_PICKS;                  -- issue records past a waiting job

  -- record pipeline stages
  stage_a    : stage_t;
  stage_c    : stage_t;
  stage_b    : bound_t;                        -- slot 0 is the older
  stage_w    : stage_t;
  stage_f    : stage_t;
  phase      : phase_t;
  w_new      : row_t;                          -- row after the walk
  w_bound    : pos_t;                          -- PSNs before it are acknowledged
  w_early    : boolean;                        -- head read as the record entered
  w_pending  : boolean;                        -- next read not commanded yet
  w_pending_at : ptr_t;
  w_left     : 0..POOL;                        -- entries not commanded yet
  w_read     : read_t;                         -- commanded, data not back
  w_age      : 0..1;                           -- cycles since the command
  w_decision : read_t;                         -- registered, decided now
  w_chain    : 0..POOL;                        -- entries retired
  w_first    : ptr_t;
  w_last     : ptr_t;
  w_cycles   : 0..2*POOL+8;
  w_decided  : 0..POOL;
  w_deferred : boolean;                        -- first read deferred
  f_new      : row_t;
  f_chain    : 0..POOL;
  f_first    : ptr_t;
  f_last     : ptr_t;
  written_q  : qp_t;                           -- row written this cycle
  overwritten : row_t;                         -- its row before the write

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

-- QP 0 posts a 1-packet Send and then a 2-response Read, QP 1 one Send.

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
  if q = 0 & w = 1 then return 2; end;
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
-- Tracking pool and QP table
-- =============================================================================

procedure complete(q: qp_t; w: wqe_t; success: boolean; acked: pos_t);
begin
  assert w = done_wqe[q] "completion out of order or repeated";
  if success then
    assert acked >= base(q, w) + len(q, w) "completion before the last PSN is acknowledged";
  end;
  done_wqe[q] := done_wqe[q] + 1;
end;

procedure clear_list(var r: row_t);
begin
  r.count := 0;
  undefine r.head;
  undefine r.tail;
  undefine r.tail_wqe;
  undefine r.tail_first;
end;

function rows_equal(a: row_t; b: row_t): boolean;
begin
  if a.una != b.una | a.nxt != b.nxt | a.count != b.count | a.failed != b.failed then
    return false;
  end;
  if a.count = 0 then return true; end;
  return a.head = b.head & a.tail = b.tail & a.tail_wqe = b.tail_wqe & a.tail_first = b.tail_first;
end;

-- A write must find the row exactly as its record read it or had it
-- forwarded.
procedure write_row(q: qp_t; r: row_t; seen: row_t; var written: boolean);
begin
  assert !written "two QP table writes in one cycle";
  assert rows_equal(table[q], seen) "row written back over an update it did not read";
  written := true;
  written_q := q;
  overwritten := table[q];
  table[q] := r;
end;

-- Append a chain of retired entries at the free list's tail. An empty list
-- takes the chain as its head, which a pop of the last entry left to it.
procedure splice(n: 0..POOL; first: ptr_t; last: ptr_t; var link_written: boolean);
begin
  if n > 0 then
    if free_count > 0 then
      assert !link_written "two link writes in one cycle";
      link_written := true;
      link[free_tail] := first;
    else
      free_head := first;
    end;
    undefine link[last];
    free_tail := last;
    free_count := free_count + n;
  end;
end;

-- a pop whose link read has not landed in C yet
function popping(s: stage_t): boolean;
begin
  return s.full & s.job = J_ISSUE & s.iss.kind != R_HOLD_ACK;
end;

-- every entry is in exactly one QP list or the free list
function pool_partitioned(): boolean;
var seen: array [ptr_t] of boolean;
var at: ptr_t;
begin
  for e: ptr_t do seen[e] := false; end;
  for q: qp_t do
    if table[q].count > 0 then
      at := table[q].head;
      for i := 1 to POOL do
        if i <= table[q].count then
          if seen[at] | isundefined(pool[at].wqe) then return false; end;
          seen[at] := true;
          if i < table[q].count then
            if isundefined(link[at]) then return false; end;
            at := link[at];
          end;
        end;
      end;
      if at != table[q].tail then return false; end;
      if pool[at].wqe != table[q].tail_wqe | pool[at].first != table[q].tail_first then return false; end;
      if pool[at].last + 1 != table[q].nxt then return false; end;
    end;
  end;
  -- an entry in flight between P and C belongs to its record
  for i: 0..1 do
    if (i = 0 & popping(stage_a)) | (i = 1 & popping(stage_c)) then
      if i = 0 then at := stage_a.alloc; else at := stage_c.alloc; end;
      if seen[at] then return false; end;
      seen[at] := true;
    end;
  end;
  if free_count > 0 then
    at := free_head;
    if popping(stage_a) & !stage_a.last then at := stage_a.spare; end;
    if popping(stage_c) & !stage_c.last then at := stage_c.spare; end;
    for i := 1 to POOL do
      if i <= free_count then
        if seen[at] then return false; end;
        seen[at] := true;
        if i < free_count then
          if isundefined(link[at]) then return false; end;
          at := link[at];
        end;
      end;
    end;
    if at != free_tail then return false; end;
  end;
  for e: ptr_t do
    if !seen[e] then return false; end;
  end;
  return true;
end;

-- =============================================================================
-- Retransmit input queues and hold
-- =============================================================================

procedure pop_record();
begin
  for i := 0 to RECORDS - 2 do
    if i + 1 < nrecords then records[i] := records[i + 1]; end;
  end;
  nrecords := nrecords - 1;
  undefine records[nrecords];
end;

-- An ACK record leaves its queue when it completes, from the head. The one
-- exception is a record dropped at DECIDE while the record ahead of it waits
-- in F. The queue pops by count, so it frees the older slot, and the queue
-- here keeps the older record, which is still owed its completion.
procedure complete_ack(a: ack_t; counted: boolean);
var at: 0..ACKS-1;
begin
  at := 0;
  if nacks > 0 & acks[0].tag != a.tag then
    assert nacks > 1 & acks[1].tag = a.tag & stage_f.full & stage_f.job = J_ACK
      & stage_f.ack.tag = acks[0].tag "ACK record completed out of order or twice";
    at := 1;
  end;
  assert nacks > 0 "ACK record completed twice";
  for i: 0..ACKS-1 do
    if i >= at & i + 1 < nacks then acks[i] := acks[i + 1]; end;
  end;
  nacks := nacks - 1;
  undefine acks[nacks];
  if counted then
    assert picked > 0 "completed ACK record was never picked";
    picked := picked - 1;
  end;
end;

procedure pop_config();
begin
  for i := 0 to CONFIGS - 2 do
    if i + 1 < nconfigs then configs[i] := configs[i + 1]; end;
  end;
  nconfigs := nconfigs - 1;
  undefine configs[nconfigs];
  chan.cfg_applied := true;
end;

procedure start_hold(q: qp_t; s: source_t);
begin
  hold_state := H_WAIT;
  hold_q := q;
  hold_src := s;
  waited := 0;
  chan.hold[OWN_RTX] := true;
  chan.hold_q[OWN_RTX] := q;
  chan.hold_set[OWN_RTX] := true;
end;

procedure end_hold();
begin
  chan.hold[OWN_RTX] := true;
  chan.hold_q[OWN_RTX] := hold_q;
  chan.hold_set[OWN_RTX] := false;
  hold_state := H_NONE;
  undefine hold_q;
  undefine hold_src;
  waited := 0;
end;

-- =============================================================================
-- Record pipeline
-- =============================================================================

procedure empty_stage(var s: stage_t);
begin
  undefine s;
  s.full := false;
end;

procedure clear_walk();
begin
  undefine w_new;
  undefine w_bound;
  w_early := false;
  w_pending := false;
  undefine w_pending_at;
  w_left := 0;
  undefine w_read;
  w_read.valid := false;
  w_age := 0;
  undefine w_decision;
  w_decision.valid := false;
  w_chain := 0;
  undefine w_first;
  undefine w_last;
  w_cycles := 0;
  w_decided := 0;
  w_deferred := false;
end;

function holds(s: stage_t; q: qp_t): boolean;
begin
  return s.full & s.q = q;
end;

function issue_queued(q: qp_t): boolean;
begin
  for i: 0..RECORDS-1 do
    if i < nrecords then
      if records[i].q = q & records[i].kind != R_HOLD_ACK then return true; end;
    end;
  end;
  return false;
end;

-- issue records of the QP not applied yet
function issue_pending(q: qp_t): 0..RECORDS+2;
var n: 0..RECORDS+2;
begin
  n := 0;
  for i: 0..RECORDS-1 do
    if i < nrecords then
      if records[i].q = q & records[i].kind != R_HOLD_ACK then n := n + 1; end;
    end;
  end;
  if stage_a.full & stage_a.job = J_ISSUE & stage_a.q = q then n := n + 1; end;
  if stage_c.full & stage_c.job = J_ISSUE & stage_c.q = q then n := n + 1; end;
  return n;
end;

procedure issue_behind(var s: stage_t; q: qp_t);
begin
  if s.full & s.job = J_ACK & s.q = q & s.ack.behind > 0 then
    s.ack.behind := s.ack.behind - 1;
  end;
end;

procedure issue_applied(q: qp_t);
begin
  for i: 0..ACKS-1 do
    if i < nacks then
      if acks[i].q = q & acks[i].behind > 0 then acks[i].behind := acks[i].behind - 1; end;
    end;
  end;
  issue_behind(stage_a, q);
  issue_behind(stage_c, q);
  issue_behind(stage_b[0], q);
  issue_behind(stage_b[1], q);
  issue_behind(stage_w, q);
end;

-- PSNs before the bound are acknowledged by a walk that starts at DECIDE
function walk_bound(s: stage_t): pos_t;
begin
  if s.job = J_ACK then return s.ack.p + 1; end;
  return s.ack.p;
end;

-- The window runs from the oldest unacknowledged PSN to the newest tracked
-- one. The clamp at the live PSN stands for the replay rules that
-- requester.m checks, and drops records from before a rewind.
function in_window(s: stage_t): boolean;
begin
  return !s.row.failed & s.ack.p >= s.row.una & s.ack.p < s.row.nxt & s.ack.p < context(s.q);
end;

function walk_starts(s: stage_t): boolean;
begin
  switch s.job
  case J_ACK:
    return s.ack.kind = A_ACK & in_window(s);
  case J_RECOVER:
    return s.source = SRC_NAK & !s.row.failed & s.ack.p > s.row.una;
  else
    return false;
  endswitch;
end;

-- The walk commands a read of an entry and its link through the pool port
-- and a link read port. The data comes back two cycles later and is
-- registered, and the entry is decided in the cycle after that.
procedure read_entry(at: ptr_t; var pool_used: boolean; var link_read: boolean);
begin
  assert !pool_used "two tracking pool accesses in one cycle";
  assert !link_read "two link reads in one cycle";
  assert !w_read.valid "walk read commanded over one in flight";
  pool_used := true;
  link_read := true;
  w_left := w_left - 1;
  w_read.valid := true;
  w_read.at := at;
  w_read.entry := pool[at];
  if w_left > 0 then w_read.link := link[at]; else undefine w_read.link; end;
  w_age := 0;
end;

-- A read registers in the cycle its data comes back, and the next one is
-- commanded in that cycle from the link it brought. An extend's pool write
-- at C defers a command by one cycle.
procedure advance_reads(defer: boolean; var pool_used: boolean; var link_read: boolean);
begin
  if w_read.valid then
    if w_age = 0 then
      w_age := 1;
    else
      assert !w_decision.valid "walk registers an entry over an undecided one";
      w_decision := w_read;
      undefine w_read;
      w_read.valid := false;
      w_age := 0;
      if w_left > 0 then
        w_pending := true;
        w_pending_at := w_decision.link;
      end;
    end;
  end;
  if w_pending & phase = W_WALK then
    if defer then
      assert w_decided = 0 & !w_early "walk read deferred after the first";
      w_deferred := true;
    else
      w_pending := false;
      read_entry(w_pending_at, pool_used, link_read);
      undefine w_pending_at;
    end;
  end;
end;

procedure start_walk(s: stage_t; defer: boolean; var pool_used: boolean; var link_read: boolean);
begin
  w_new := s.row;
  w_bound := walk_bound(s);
  phase := W_WALK;
  if !w_early then
    w_left := s.row.count;
    w_pending := true;
    w_pending_at := s.row.head;
  end;
  advance_reads(defer, pool_used, link_read);
end;

-- The rewind, error and reset steps of a held QP, run alone.
procedure apply_move(var row_written: boolean; var link_written: boolean);
var live: pos_t;
var keep: 0..POOL;
var at: ptr_t;
var kept: ptr_t;
var r: row_t;
var p: pos_t;
begin
  alias q: stage_w.q do
    assert held[OWN_RTX][q] & !busy[q] & hold_state = H_HELD & hold_q = q
      "recovery move of a QP that is not held";
    assert !stage_a.full & !stage_c.full & !stage_b[0].full & !stage_f.full
      "recovery move not alone in the pipeline";
    r := stage_w.row;
    live := context(q);
    if stage_w.source = SRC_NAK & stage_w.ack.kind = A_NAK & !r.failed then
      p := stage_w.ack.p;
      assert r.una = p "rewind before the NAK's acknowledgement";
      chan.credit := chan.credit + live - p;
      context_write(q, p);

      -- keep the entries that start before p
      keep := 0;
      undefine kept;
      if r.count > 0 then
        at := r.head;
        for i := 1 to POOL do
          if i <= r.count then
            if pool[at].first < p then
              keep := i;
              kept := at;
            end;
            if i < r.count then at := link[at]; end;
          end;
        end;
      end;
      if keep < r.count then
        if keep = 0 then at := r.head; else at := link[kept]; end;
        for i := 1 to POOL do
          if i <= r.count - keep then
            undefine pool[at];
            if i < r.count - keep then at := link[at]; end;
          end;
        end;
        if keep = 0 then
          splice(r.count, r.head, r.tail, link_written);
        else
          splice(r.count - keep, link[kept], r.tail, link_written);
        end;
      end;
      if keep > 0 then
        undefine link[kept];
        if op(q, pool[kept].wqe) = OP_READ & pool[kept].last >= p then
          pool[kept].last := p - 1;
          pool[kept].done := false;
        end;
      end;

      clear_list(r);
      if keep > 0 then
        r.count := keep;
        r.head := stage_w.row.head;
        r.tail := kept;
        r.tail_wqe := pool[kept].wqe;
        r.tail_first := pool[kept].first;
      end;
      if keep > 0 then r.nxt := pool[kept].last + 1; else r.nxt := p; end;
      write_row(q, r, stage_w.row, row_written);
      wire[q] := p;
      chan.flush := true;
      chan.flush_q := q;
      chan.flush_wqe := wqe_at(q, p);
      chan.flush_error := false;

      -- The hold stays until the prefetch unit has cleared has-work, or a
      -- grant could pair the rewound send state with the old head WQE.
      phase := W_RELEASE;
    else
      if !r.failed then
        chan.credit := chan.credit + live - r.una;
        if r.count > 0 then
          at := r.head;
          for i := 1 to POOL do
            if i <= r.count then
              undefine pool[at];
              if i < r.count then at := link[at]; end;
            end;
          end;
          splice(r.count, r.head, r.tail, link_written);
        end;
        clear_list(r);
        r.una := live;
        r.nxt := live;
        r.failed := true;
        write_row(q, r, stage_w.row, row_written);
        qp_error[q] := true;
        chan.block := true;
        chan.block_q := q;
        chan.flush := true;
        chan.flush_q := q;
        chan.flush_wqe := done_wqe[q];
        chan.flush_error := true;
      end;

      -- blocked in the same cycle, so the release needs no flush wait
      end_hold();
      if stage_w.source = SRC_CONFIG then
        pop_config();
      else
        complete_ack(stage_w.ack, false);
        nak_passed := false;
      end;
      empty_stage(stage_w);
      clear_walk();
    end;
  end;
end;

-- F: write back the row, append the retired chain, return the credits.
procedure finish_cycle(var row_written: boolean; var link_written: boolean);
var s: stage_t;
begin
  if !stage_f.full then return; end;
  s := stage_f;

  -- The record in C took the row before this write, and an issue record in
  -- C writes the row and a link itself.
  if stage_c.full & (stage_c.q = s.q | stage_c.job = J_ISSUE) then
    cover "F waits for a record of its QP in C" stage_c.q = s.q;
    cover "F waits for an issue record in C" stage_c.q != s.q;
    return;
  end;

  write_row(s.q, f_new, s.row, row_written);
  for i: 0..BOUND-1 do
    if holds(stage_b[i], s.q) then
      cover "row forwarded from F to B" true;
      stage_b[i].row := f_new;
    end;
  end;

  -- The read of a record in A was commanded before this write, so C takes
  -- the row that F keeps for a cycle.
  if holds(stage_a, s.q) then
    cover "row kept by F taken in C" true;
    stage_a.row := f_new;
  end;
  splice(f_chain, f_first, f_last, link_written);
  chan.credit := chan.credit + f_new.una - s.row.una;
  if s.job = J_ACK then
    complete_ack(s.ack, true);
  else
    assert !stage_w.full "recovery steps while W is taken";
    stage_w := s;
    stage_w.row := f_new;
    phase := W_STEPS;
  end;
  empty_stage(stage_f);
  undefine f_new;
  f_chain := 0;
  undefine f_first;
  undefine f_last;
end;

-- W: DECIDE, the retirement walk and the recovery steps. A stop hands the
-- record to F for the next cycle.
procedure walk_stage(c: chan_t; defer: boolean; var pool_used: boolean; var link_read: boolean;
                     var row_written: boolean; var link_written: boolean;
                     var nak_pass: boolean);
var s: stage_t;
var e: entry_t;
var stop: boolean;
begin
  if !stage_w.full then return; end;
  s := stage_w;
  switch phase
  case W_DECIDE:
    w_cycles := w_cycles + 1;
    if walk_starts(s) & stage_f.full then
      -- the walk result registers are still F's
      advance_reads(defer, pool_used, link_read);
    elsif s.job = J_ACK then
      assert s.ack.behind = 0 "ACK record applied before an issue record queued ahead of it";
      if walk_starts(s) then
        assert s.ack.p < context(s.q) "acknowledged a PSN that was not sent";
        start_walk(s, defer, pool_used, link_read);
      elsif s.ack.kind != A_ACK & in_window(s) then
        -- stays at the head for its hold, and later picks go back
        assert nacks > 0 & acks[0].tag = s.ack.tag "passing NAK is not at the head";
        assert !stage_f.full "NAK passes while an older record waits in F";
        nak_pass := true;
        nak_passed := true;
        empty_stage(stage_w);
        clear_walk();
      else
        complete_ack(s.ack, true);
        empty_stage(stage_w);
        clear_walk();
      end;
    else
      if walk_starts(s) then
        start_walk(s, defer, pool_used, link_read);
      else
        phase := W_STEPS;
      end;
    end;

  case W_WALK:
    w_cycles := w_cycles + 1;
    stop := false;
    if w_decision.valid then
      w_decided := w_decided + 1;
      e := w_decision.entry;
      if e.last < w_bound then
        if e.done then complete(s.q, e.wqe, true, w_bound); end;
        if w_chain = 0 then w_first := w_decision.at; end;
        w_last := w_decision.at;
        w_chain := w_chain + 1;
        w_new.count := w_new.count - 1;
        if w_new.count = 0 then
          clear_list(w_new);
          stop := true;
        else
          w_new.head := w_decision.link;
          if e.last + 1 = w_bound then stop := true; end;
        end;
      else
        stop := true;
      end;
      undefine w_decision;
      w_decision.valid := false;
    end;
    if stop then
      assert !stage_f.full "walk stops while F is taken";
      if w_early then
        assert w_cycles <= 2 * w_decided + 1 "walk with its head read on entry took more than 2n + 1 cycles in W";
      elsif !w_deferred then
        assert w_cycles <= 2 * w_decided + 2 "walk took more than 2n + 2 cycles in W";
      else
        assert w_cycles <= 2 * w_decided + 3 "deferred walk took more than 2n + 3 cycles in W";
      end;
      if w_bound > w_new.una then w_new.una := w_bound; end;
      stage_f := s;
      f_new := w_new;
      f_chain := w_chain;
      if w_chain > 0 then
        f_first := w_first;
        f_last := w_last;
      end;
      empty_stage(stage_w);
      clear_walk();
    else
      assert w_read.valid | w_pending "walk with nothing to read or decide";
      advance_reads(defer, pool_used, link_read);
    end;

  case W_STEPS:
    phase := W_APPLY;

  case W_APPLY:
    apply_move(row_written, link_written);

  case W_RELEASE:
    if c.flush_done then
      end_hold();
      complete_ack(s.ack, false);
      nak_passed := false;
      empty_stage(stage_w);
      clear_walk();
    end;
  endswitch;
end;

-- C: issue records apply their row update from the RAM data and leave. The
-- pop's link read lands here and becomes the free head, unless the pop took
-- the last entry.
procedure apply_issue(s: stage_t; var pool_used: boolean; var row_written: boolean;
                      var link_written: boolean);
var r: row_t;
begin
  alias q: s.q do
    r := s.row;
    assert !r.failed "issue record after the error move";
    if !s.last then free_head := s.spare; end;
    if s.iss.kind = R_READ then
      assert r.count = 0 | r.tail_wqe = s.iss.wqe "Read extension of another message";
      assert !pool_used "two tracking pool accesses in one cycle";
      pool_used := true;
      pool[s.alloc].wqe := s.iss.wqe;
      pool[s.alloc].first := s.iss.first;
      pool[s.alloc].last := s.iss.last;
      pool[s.alloc].done := s.iss.done;
    end;
    if r.count > 0 then
      assert !link_written "two link writes in one cycle";
      link_written := true;
      link[r.tail] := s.alloc;
    else
      r.head := s.alloc;
    end;
    undefine link[s.alloc];
    r.tail := s.alloc;
    r.count := r.count + 1;
    r.tail_wqe := s.iss.wqe;
    r.tail_first := s.iss.first;
    r.nxt := s.iss.last + 1;
    write_row(q, r, s.row, row_written);
    issue_applied(q);
  end;
end;

-- P: pick at most one record into A. The checks use the stages as they stood
-- at the start of the cycle (sa, sc, sb, sw, sf).
procedure pick(sa: stage_t; sc: stage_t; sb: bound_t; sw: stage_t;
               sf: stage_t; quiet: boolean; head_waits: boolean; var pool_used: boolean;
               var link_read: boolean);
var s: stage_t;
var m: rec_t;
var a: ack_t;
var recover_ready: boolean;
var job_waits: boolean;
var waiting: boolean;
var empty: boolean;
var bound_count: 0..BOUND+2;
begin
  if (sa.full & (sa.job = J_FLUSH | sa.job = J_RECOVER)) | (sc.full & (sc.job = J_FLUSH | sc.job = J_RECOVER))
     | (sb[0].full & sb[0].job = J_RECOVER) | (sw.full & sw.job = J_RECOVER) | (sf.full & sf.job = J_RECOVER) then
    return;
  end;

  recover_ready := hold_state = H_HELD;
  job_waits := recover_ready | flush_rec;
  waiting := job_waits | nconfigs > 0;
  empty := !sa.full & !sc.full & !sb[0].full & !sw.full & !sf.full;
  if !job_waits then turn := 0; end;
  undefine s;
  s.full := false;

  -- recovery jobs and flush records run alone
  if job_waits & empty then
    s.full := true;
    turn := 0;
    if recover_ready then
      s.job := J_RECOVER;
      s.q := hold_q;
      s.source := hold_src;
      if hold_src = SRC_NAK then s.ack := acks[0]; end;
    else
      s.job := J_FLUSH;
      s.q := flush_rec_q;
      s.wqe := flush_rec_wqe;
      flush_rec := false;
      undefine flush_rec_q;
      undefine flush_rec_wqe;
    end;

  -- hold acknowledgement
  elsif nrecords > 0 & records[0].kind = R_HOLD_ACK then
    assert hold_state = H_WAIT & hold_q = records[0].q "hold acknowledgement nobody waits for";
    hold_state := H_HELD;
    pop_record();

  -- issue record, every one an append or an extend here
  elsif nrecords > 0 & quiet & !(job_waits & turn = TURN_PICKS)
        & !holds(sa, records[0].q) & !holds(sc, records[0].q) & !holds(sb[0], records[0].q)
        & !holds(sb[1], records[0].q) & !holds(sw, records[0].q) & !holds(sf, records[0].q)
        & !(sa.full & sa.job = J_ISSUE) & !(sc.full & sc.job = J_ISSUE & sc.iss.kind = R_READ) then
    m := records[0];
    assert free_count > 0 "issue record waits for a free tracking entry";
    pop_record();
    if job_waits then
      cover "issue record passes a waiting job" true;
      turn := turn + 1;
    end;
    s.full := true;
    s.job := J_ISSUE;
    s.q := m.q;
    s.iss := m;

    -- pop the free head and read its link
    assert !link_read "two link reads in one cycle";
    link_read := true;
    s.alloc := free_head;
    s.last := free_count = 1;
    if free_count > 1 then s.spare := link[free_head]; end;
    free_count := free_count - 1;
    if free_count = 0 then
      cover "pop of the last free entry" true;
      undefine free_head;
      undefine free_tail;
    end;
    if m.kind = R_MESSAGE then
      assert !pool_used "two tracking pool accesses in one cycle";
      pool_used := true;
      pool[s.alloc].wqe := m.wqe;
      pool[s.alloc].first := m.first;
      pool[s.alloc].last := m.last;
      pool[s.alloc].done := m.done;
    end;

  -- ACK record, the first one not picked yet
  elsif picked < nacks & !waiting & !head_waits then
    a := acks[picked];
    bound_count := 0;
    if sa.full & sa.job = J_ACK then bound_count := bound_count + 1; end;
    if sc.full & sc.job = J_ACK then bound_count := bound_count + 1; end;
    for i: 0..BOUND-1 do
      if sb[i].full then bound_count := bound_count + 1; end;
    end;
    if !issue_queued(a.q) & !holds(sa, a.q) & !holds(sc, a.q) & !holds(sb[0], a.q)
       & !holds(sb[1], a.q) & bound_count <= 1 then
      cover "ACK record picked with another bound for B" bound_count = 1;
      picked := picked + 1;
      s.full := true;
      s.job := J_ACK;
      s.q := a.q;
      s.ack := a;
    end;
  end;

  -- The row read returns every write commanded in this cycle or earlier.
  if s.full then
    assert !stage_a.full "A still taken at a pick";
    s.row := table[s.q];
    stage_a := s;
  end;
end;

-- one record pipeline cycle
procedure rtx_cycle(c: chan_t);
var quiet: boolean;
var defer: boolean;
var pool_used: boolean;
var link_read: boolean;
var row_written: boolean;
var link_written: boolean;
var nak_pass: boolean;
var entered: boolean;
var head_waits: boolean;
var sa: stage_t;
var sc: stage_t;
var sb: bound_t;
var sw: stage_t;
var sf: stage_t;
begin
  if c.to_error then
    assert nconfigs < CONFIGS "configuration queue overflow";
    configs[nconfigs] := c.to_error_q;
    nconfigs := nconfigs + 1;
  end;

  -- hold of the QP under recovery
  if hold_state = H_WAIT then
    waited := waited + 1;
    assert waited <= RTX_BOUND "retransmit hold not acknowledged within the bound";
  end;
  if hold_state = H_NONE then
    if nconfigs > 0 then
      start_hold(configs[0], SRC_CONFIG);
    elsif nak_passed then
      start_hold(acks[0].q, SRC_NAK);
    end;
  end;

  -- The issue pick looks at the back end before any stage moves.
  head_waits := nak_passed;
  sa := stage_a;
  sc := stage_c;
  sb := stage_b;
  sw := stage_w;
  sf := stage_f;
  quiet := !(sw.full & phase = W_DECIDE & walk_starts(sw) & !w_early) & !w_pending
         & !(w_read.valid & w_left > 0) & !w_decision.valid;
  defer := sc.full & sc.job = J_ISSUE & sc.iss.kind = R_READ;
  pool_used := false;
  link_read := false;
  row_written := false;
  link_written := false;
  nak_pass := false;
  entered := false;
  undefine written_q;
  undefine overwritten;

  finish_cycle(row_written, link_written);
  walk_stage(c, defer, pool_used, link_read, row_written, link_written, nak_pass);

  -- The older record of B moves on once W is free and no record of its QP
  -- is in W or F, but not behind a NAK that passed at DECIDE, which must
  -- cancel it. A NAK also needs F empty in its DECIDE cycle.
  if stage_b[0].full & !stage_w.full & !holds(sw, stage_b[0].q) & !holds(sf, stage_b[0].q) & !nak_pass
     & !(stage_b[0].job = J_ACK & stage_b[0].ack.kind != A_ACK & stage_f.full) then
    stage_w := stage_b[0];
    phase := W_DECIDE;
    entered := true;
    stage_b[0] := stage_b[1];
    empty_stage(stage_b[1]);
  end;

  -- C
  empty_stage(stage_c);
  if sc.full then
    switch sc.job
    case J_ISSUE:
      apply_issue(sc, pool_used, row_written, link_written);
    case J_FLUSH:
      complete(sc.q, sc.wqe, false, 0);
    else
      assert !stage_b[BOUND-1].full "C holds a record that B cannot take";
      if stage_b[0].full then stage_b[1] := sc; else stage_b[0] := sc; end;
    endswitch;
  end;

  -- A
  stage_c := stage_a;
  empty_stage(stage_a);

  pick(sa, sc, sb, sw, sf, quiet, head_waits, pool_used, link_read);

  -- Early head read of a record entering W, skipped for an append or pop at
  -- P or an extend at C, in which case DECIDE reads the head.
  if entered & walk_starts(stage_w) then
    if pool_used | link_read then
      cover "head read on entry skipped" true;
    else
      w_left := stage_w.row.count;
      read_entry(stage_w.row.head, pool_used, link_read);
      w_early := true;
    end;
  end;

  -- A passing NAK cancels the ACK records picked after it, which are in A, C
  -- and B by the end of its DECIDE cycle.
  if nak_pass then
    cover "passing NAK cancels a pick" (stage_a.full & stage_a.job = J_ACK)
      | (stage_c.full & stage_c.job = J_ACK) | stage_b[0].full;
    if stage_a.full & stage_a.job = J_ACK then empty_stage(stage_a); end;
    if stage_c.full & stage_c.job = J_ACK then empty_stage(stage_c); end;
    for i: 0..BOUND-1 do
      if stage_b[i].full & stage_b[i].job = J_ACK then empty_stage(stage_b[i]); end;
    end;
    assert !stage_b[0].full & !stage_b[1].full "record left in B behind a passing NAK";
    picked := 0;
  end;
  undefine written_q;
  undefine overwritten;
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

  -- flush mode: every WQE from the oldest uncompleted one becomes a record,
  -- offered one at a time
  for q: qp_t do
    if flushing[q] & head[q] < posted(q) & !flush_rec then
      cover "flush record" true;
      flush_rec := true;
      flush_rec_q := q;
      flush_rec_wqe := head[q];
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
-- wait until its move has ended, release.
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
    regs := RG_APPLY;
  case RG_APPLY:
    cover "command waits for another QP's recovery" hold_state != H_NONE & hold_q != regs_q;
    if c.cfg_applied then regs := RG_RELEASE; end;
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
  chan.flush_done := false;
  chan.regs_ack := false;
  chan.to_error := false;
  chan.cfg_applied := false;
end;

startstate
var first: boolean;
var previous: ptr_t;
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
    undefine table[q];
    table[q].una := 0;
    table[q].nxt := 0;
    table[q].failed := false;
    clear_list(table[q]);
    done_wqe[q] := 0;
    state_seen[q] := 0;
    wire[q] := 0;
  end;

  -- every tracking entry starts on the free list
  undefine pool;
  undefine link;
  first := true;
  for e: ptr_t do
    if first then free_head := e; else link[previous] := e; end;
    first := false;
    previous := e;
  end;
  free_tail := previous;
  free_count := POOL;
  turn := 0;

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
  picked := 0;
  nak_passed := false;
  undefine configs;
  nconfigs := 0;
  flush_rec := false;
  undefine flush_rec_q;
  undefine flush_rec_wqe;
  hold_state := H_NONE;
  undefine hold_q;
  undefine hold_src;
  empty_stage(stage_a);
  empty_stage(stage_c);
  for i: 0..BOUND-1 do empty_stage(stage_b[i]); end;
  empty_stage(stage_w);
  empty_stage(stage_f);
  undefine phase;
  clear_walk();
  undefine f_new;
  f_chain := 0;
  undefine f_first;
  undefine f_last;
  undefine written_q;
  undefine overwritten;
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

-- A record takes the lowest tag that no queued record holds, so tags add
-- no state of their own.
procedure push_ack(k: ack_kind_t; q: qp_t; p: pos_t);
var tag: tag_t;
var taken: boolean;
begin
  tag := 0;
  for t: tag_t do
    taken := false;
    for i: 0..ACKS-1 do
      if i < nacks then
        if acks[i].tag = t then taken := true; end;
      end;
    end;
    if taken & tag = t & t < ACKS - 1 then tag := t + 1; end;
  end;
  acks[nacks].kind := k;
  acks[nacks].q := q;
  acks[nacks].p := p;
  acks[nacks].tag := tag;
  acks[nacks].behind := issue_pending(q);
  nacks := nacks + 1;
end;

ruleset q: qp_t do

  -- coalesced ACK of everything on the wire
  rule "ACK"
    nacks < ACKS & table[q].una < wire[q] & !table[q].failed
  ==>
  begin
    push_ack(A_ACK, q, wire[q] - 1);
  end;

  -- sequence NAK at the oldest or the newest PSN on the wire
  rule "NAK oldest"
    nacks < ACKS & table[q].una < wire[q] & !table[q].failed & events < EVENTS
  ==>
  begin
    events := events + 1;
    push_ack(A_NAK, q, table[q].una);
  end;

  rule "NAK newest"
    nacks < ACKS & table[q].una + 1 < wire[q] & !table[q].failed & events < EVENTS
  ==>
  begin
    events := events + 1;
    push_ack(A_NAK, q, wire[q] - 1);
  end;

  rule "fatal NAK"
    nacks < ACKS & table[q].una < wire[q] & !table[q].failed & events < EVENTS
  ==>
  begin
    events := events + 1;
    push_ack(A_FATAL, q, table[q].una);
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
    + (context(0) - table[0].una) + (context(1) - table[1].una) = CREDITS;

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

invariant "tracking lists and free list hold every entry once"
  pool_partitioned();

liveness "every WQE completes"
  forall q: qp_t do done_wqe[q] = posted(q) end;
