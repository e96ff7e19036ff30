-- =============================================================================
-- requester.m : go-back-N messages between requester and responder
-- =============================================================================

-- The requester is the whole transmit engine, and each rule is one packet
-- issued or one record applied, as if every action took its hold at once.
-- The issue pipeline and the hold sit in pipeline.m. PSNs run modulo PSNS
-- instead of 2^24 and the start PSNs sit just below the wrap. Every packet
-- carries its stream position as a ghost field, which stands for its
-- payload bytes.
--
-- Each QP has one in-order channel each way. The network loses and
-- duplicates messages, and the responder can refuse a Send with an RNR NAK
-- or any request with a remote access NAK. These, and ACK timeouts that
-- fire while traffic is still in flight, share a budget of FAULTS per run,
-- so the last fault is followed by a network that delivers.

-- =============================================================================
-- Sizes
-- =============================================================================

const
  NQP     : 2;    -- queue pairs
  PSNS    : 8;    -- PSN modulus
  HALF    : 4;    -- responder's duplicate window
  CREDITS : 3;    -- PSN credits shared by both QPs
  NW      : 2;    -- WQEs posted per QP
  MAXLEN  : 2;    -- packets or responses per WQE
  NPOS    : 4;    -- stream positions per QP
  NRD     : 2;    -- Read requests the responder remembers
  CHAN    : 3;    -- messages one channel holds
  FAULTS  : 2;    -- losses, duplicates, early timeouts and NAKs per run
  RETRY   : 2;    -- transport retry count

-- =============================================================================
-- Types
-- =============================================================================

type
  qp_t     : 0..NQP-1;
  psn_t    : 0..PSNS-1;
  wqe_t    : 0..NW-1;
  widx_t   : 0..NW;
  pos_t    : 0..NPOS;
  len_t    : 0..MAXLEN;
  credit_t : 0..CREDITS;
  op_t     : enum { OP_SEND, OP_WRITE, OP_READ };

  qp_state_t : enum { QS_RTS, QS_RNR_WAIT, QS_ERROR };

  -- one per message, extended by each further Read request
  entry_t : record
    wqe   : wqe_t;
    first : psn_t;
    last  : psn_t;
    done  : boolean;
  end;

  requester_t : record
    state    : qp_state_t;
    live     : psn_t;
    send_wqe : widx_t;
    send_ofs : 0..MAXLEN-1;
    una      : psn_t;
    count    : 0..NW;
    entries  : array [0..NW-1] of entry_t;
    ignore   : boolean;    -- drop records passing a missing response
    replay   : boolean;    -- the responder may be ahead of the live PSN
    horizon  : psn_t;      -- live PSN when the replay began
    nak_psn  : psn_t;      -- PSN of the last sequence NAK rewind
    retry    : 0..RETRY;
    done_wqe : widx_t;
    got      : array [0..NPOS-1] of boolean;   -- Read responses taken
  end;

  read_req_t : record
    first : psn_t;
    last  : psn_t;
    pos   : pos_t;
  end;

  responder_t : record
    accepted : pos_t;      -- also the expected PSN, from the start PSN
    nak_sent : boolean;
    ack_owed : boolean;
    dead     : boolean;
    reads    : 0..NRD;
    read     : array [0..NRD-1] of read_req_t;
    work     : len_t;
    work_psn : psn_t;
    work_pos : pos_t;
  end;

  pkt_kind_t : enum { PK_SEND, PK_READ };

  pkt_t : record
    kind : pkt_kind_t;
    psn  : psn_t;
    pos  : pos_t;
    n    : len_t;
  end;

  rsp_kind_t : enum { RS_ACK, RS_NAK_SEQ, RS_NAK_RNR, RS_NAK_ACCESS, RS_READ };

  rsp_t : record
    kind : rsp_kind_t;
    psn  : psn_t;
    pos  : pos_t;
  end;

  pkt_chan_t : record
    count : 0..CHAN;
    msg   : array [0..CHAN-1] of pkt_t;
  end;

  rsp_chan_t : record
    count : 0..CHAN;
    msg   : array [0..CHAN-1] of rsp_t;
  end;

var
  req    : array [qp_t] of requester_t;
  rsp    : array [qp_t] of responder_t;
  wire   : array [qp_t] of pkt_chan_t;
  back   : array [qp_t] of rsp_chan_t;
  free   : credit_t;
  faults : 0..FAULTS;
  hits   : array [qp_t] of 0..FAULTS;   -- faults that struck each QP

-- =============================================================================
-- Workload
-- =============================================================================

-- QP 0 posts a 2-packet Write and then a 2-response Read, QP 1 a
-- 1-response Read and then a Send. Starting at PSN 6 and 7 puts the wrap
-- inside both streams.

function op(q: qp_t; w: wqe_t): op_t;
begin
  if q = 0 then
    if w = 0 then return OP_WRITE; end;
    return OP_READ;
  end;
  if w = 0 then return OP_READ; end;
  return OP_SEND;
end;

function len(q: qp_t; w: wqe_t): len_t;
begin
  if q = 0 then return 2; end;
  return 1;
end;

function start(q: qp_t): psn_t;
begin
  return 6 + q;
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

-- =============================================================================
-- PSN arithmetic
-- =============================================================================

function add(a: psn_t; k: 0..PSNS): psn_t;
begin
  return (a + k) % PSNS;
end;

function dist(a: psn_t; b: psn_t): psn_t;
begin
  return (b + PSNS - a) % PSNS;
end;

function at_or_past(a: psn_t; b: psn_t): boolean;
begin
  return dist(b, a) < HALF;
end;

function pos_of(q: qp_t; p: psn_t): psn_t;
begin
  return dist(start(q), p);
end;

-- =============================================================================
-- Channels
-- =============================================================================

procedure send_pkt(q: qp_t; k: pkt_kind_t; p: psn_t; pos: pos_t; n: len_t);
begin
  alias c: wire[q] do
    assert c.count < CHAN "packet channel overflow";
    c.msg[c.count].kind := k;
    c.msg[c.count].psn := p;
    c.msg[c.count].pos := pos;
    c.msg[c.count].n := n;
    c.count := c.count + 1;
  end;
end;

procedure send_rsp(q: qp_t; k: rsp_kind_t; p: psn_t; pos: pos_t);
begin
  alias c: back[q] do
    assert c.count < CHAN "response channel overflow";
    c.msg[c.count].kind := k;
    c.msg[c.count].psn := p;
    if k = RS_READ then c.msg[c.count].pos := pos; end;
    c.count := c.count + 1;
  end;
end;

procedure drop_pkt(q: qp_t; i: 0..CHAN-1);
begin
  alias c: wire[q] do
    for j := i to CHAN - 2 do
      if j + 1 < c.count then c.msg[j] := c.msg[j + 1]; end;
    end;
    c.count := c.count - 1;
    undefine c.msg[c.count];
  end;
end;

procedure drop_rsp(q: qp_t; i: 0..CHAN-1);
begin
  alias c: back[q] do
    for j := i to CHAN - 2 do
      if j + 1 < c.count then c.msg[j] := c.msg[j + 1]; end;
    end;
    c.count := c.count - 1;
    undefine c.msg[c.count];
  end;
end;

-- =============================================================================
-- Requester
-- =============================================================================

procedure fault(q: qp_t);
begin
  faults := faults + 1;
  hits[q] := hits[q] + 1;
end;

function outstanding(q: qp_t): credit_t;
begin
  if req[q].state = QS_ERROR then return 0; end;
  return dist(req[q].una, req[q].live);
end;

-- The window runs from the oldest unacknowledged PSN to the newest tracked
-- one, and during a replay at least to the horizon.
function in_window(q: qp_t; p: psn_t): boolean;
begin
  alias r: req[q] do
    if r.replay then
      if dist(r.una, p) < dist(r.una, r.horizon) then return true; end;
    end;
    if r.count = 0 then return false; end;
    return dist(r.una, p) < dist(r.una, add(r.entries[r.count - 1].last, 1));
  end;
end;

-- index of the oldest tracked Read, or NW when there is none
function oldest_read(q: qp_t): widx_t;
begin
  alias r: req[q] do
    for i := 0 to NW - 1 do
      if i < r.count then
        if op(q, r.entries[i].wqe) = OP_READ then return i; end;
      end;
    end;
  end;
  return NW;
end;

-- next response expected by the oldest Read
function expected(q: qp_t; i: wqe_t): psn_t;
begin
  alias r: req[q] do alias e: r.entries[i] do
    if dist(e.first, r.una) <= dist(e.first, e.last) then return r.una; end;
    return e.first;
  end; end;
end;

function missing(q: qp_t; i: wqe_t): boolean;
begin
  alias e: req[q].entries[i] do
    return dist(e.first, expected(q, i)) <= dist(e.first, e.last);
  end;
end;

procedure complete(q: qp_t; w: wqe_t; success: boolean);
begin
  assert w = req[q].done_wqe "completion out of order or repeated";
  if success then
    if op(q, w) = OP_READ then
      for k := 0 to NPOS - 1 do
        if k >= base(q, w) & k < base(q, w) + len(q, w) then
          assert req[q].got[k] "Read completed before its last response";
        end;
      end;
    else
      assert rsp[q].accepted >= base(q, w) + len(q, w) "message completed before the responder took it";
    end;
  end;
  req[q].done_wqe := req[q].done_wqe + 1;
end;

-- retire acknowledged messages from the head of the list
procedure retire(q: qp_t);
var more: boolean;
begin
  alias r: req[q] do
    more := true;
    while more & r.count > 0 do
      alias h: r.entries[0] do
        if h.done & dist(h.first, r.una) > dist(h.first, h.last) then
          complete(q, h.wqe, true);
          for i := 0 to NW - 2 do
            if i + 1 < r.count then r.entries[i] := r.entries[i + 1]; end;
          end;
          r.count := r.count - 1;
          undefine r.entries[r.count];
        else
          more := false;
        end;
      end;
    end;
  end;
end;

-- acknowledge every PSN before p
procedure ack_before(q: qp_t; p: psn_t);
begin
  alias r: req[q] do
    free := free + dist(r.una, p);
    r.una := p;
    retire(q);
    if r.replay then
      if at_or_past(r.una, r.horizon) then
        r.replay := false;
        undefine r.horizon;
        r.ignore := false;
      end;
    end;
  end;
end;

-- During a replay the responder may hold PSNs that have not been sent again.
-- The segmenter reports every replayed packet, so the retransmit unit knows
-- the live PSN, and a record acknowledges nothing at or past it. Returns the
-- first PSN left unacknowledged by a record that acknowledges those before p.
function bound(q: qp_t; p: psn_t): psn_t;
begin
  alias r: req[q] do
    if dist(r.una, p) <= dist(r.una, r.live) then return p; end;
    assert r.replay "acknowledged a PSN that was not sent";
    cover "record clamped at the live PSN" true;
    return r.live;
  end;
end;

procedure ack_through(q: qp_t; p: psn_t);
var b: psn_t;
begin
  alias r: req[q] do
    b := bound(q, add(p, 1));
    if b != r.una then
      r.retry := RETRY;
      undefine r.nak_psn;
    end;
    ack_before(q, b);
  end;
end;

procedure start_replay(q: qp_t);
begin
  alias r: req[q] do
    if !r.replay then
      r.replay := true;
      r.horizon := r.live;
    elsif dist(r.una, r.live) > dist(r.una, r.horizon) then
      r.horizon := r.live;
    end;
  end;
end;

procedure to_error(q: qp_t);
begin
  alias r: req[q] do
    free := free + dist(r.una, r.live);
    while r.done_wqe < NW do
      complete(q, r.done_wqe, false);
    end;
    r.state := QS_ERROR;
    r.count := 0;
    undefine r.entries;
    undefine r.send_ofs;
    r.send_wqe := NW;
    r.ignore := false;
    r.replay := false;
    undefine r.horizon;
    undefine r.nak_psn;
  end;
end;

-- Each retry should be paid for by a fault, unless the responder is dead.
procedure retries_out(q: qp_t);
begin
  assert hits[q] > RETRY | rsp[q].dead "retries ran out with fewer faults than retries";
  cover "retries ran out" true;
  to_error(q);
end;

-- go back to p: the message holding p restarts at p's offset
procedure rewind(q: qp_t; p: psn_t);
var found: boolean;
begin
  alias r: req[q] do
    -- Packets of a replay still in flight can fill the gap at p, so a
    -- rewind during a replay carries the horizon along.
    if r.replay then start_replay(q); end;
    cover "rewind across the PSN wrap" p > r.live;
    free := free + dist(p, r.live);
    found := false;
    for i := 0 to NW - 1 do
      if !found & i < r.count then
        alias e: r.entries[i] do
          if dist(e.first, p) <= dist(e.first, e.last) then
            found := true;
            r.send_wqe := e.wqe;
            if e.first = p then
              r.send_ofs := 0;
              r.count := i;
            else
              r.send_ofs := dist(e.first, p);
              r.count := i + 1;

              -- A Read keeps only the responses before p. The repeated
              -- request extends the entry again.
              if op(q, e.wqe) = OP_READ then
                cover "rewind inside a Read" true;
                e.last := add(p, PSNS - 1);
                e.done := false;
              end;
            end;
          end;
        end;
      end;
    end;
    assert found | p = r.live "rewind PSN is not tracked";
    for i := 0 to NW - 1 do
      if i >= r.count then undefine r.entries[i]; end;
    end;
    r.live := p;
  end;
end;

procedure sequence_error(q: qp_t; p: psn_t);
begin
  alias r: req[q] do
    ack_before(q, p);
    if r.retry = 0 then
      retries_out(q);
    else
      r.retry := r.retry - 1;
      rewind(q, p);
    end;
  end;
end;

procedure implied_error(q: qp_t; p: psn_t);
begin
  cover "implied sequence error" true;
  start_replay(q);
  sequence_error(q, p);
  if req[q].state = QS_RTS then req[q].ignore := true; end;
end;

-- A record that passes a missing Read response means the response was lost.
function passes_read(q: qp_t; p: psn_t; inclusive: boolean): boolean;
var i: widx_t;
begin
  alias r: req[q] do
    i := oldest_read(q);
    if i = NW then return false; end;
    if !missing(q, i) then return false; end;
    if inclusive then
      return dist(r.una, expected(q, i)) <= dist(r.una, p);
    end;
    return dist(r.una, expected(q, i)) < dist(r.una, p);
  end;
end;

-- Records from before a timeout or implied rewind keep arriving, and they
-- pass the response that the repeated request will bring. Until it comes
-- they are dropped, so one loss costs one retry.
procedure passed_read(q: qp_t);
begin
  cover "record passed a missing Read response while ignoring" req[q].ignore;
  if !req[q].ignore then implied_error(q, expected(q, oldest_read(q))); end;
end;

procedure on_ack(q: qp_t; p: psn_t);
begin
  if !in_window(q, p) then return; end;
  if passes_read(q, p, true) then
    passed_read(q);
    return;
  end;
  ack_through(q, p);
end;

procedure on_read_rsp(q: qp_t; p: psn_t; pos: pos_t);
var i: widx_t;
var e: psn_t;
begin
  alias r: req[q] do
    if !in_window(q, p) then return; end;
    i := oldest_read(q);
    if i = NW then return; end;
    if !missing(q, i) then return; end;
    e := expected(q, i);
    if p = e then
      assert pos = pos_of(q, p) "Read response carries the wrong bytes";
      if bound(q, add(p, 1)) = add(p, 1) then
        r.got[pos] := true;
        r.ignore := false;
      end;
      ack_through(q, p);
    elsif dist(r.una, p) > dist(r.una, e) then
      passed_read(q);
    end;
  end;
end;

procedure on_nak(q: qp_t; k: rsp_kind_t; p: psn_t);
begin
  alias r: req[q] do
    if !in_window(q, p) then return; end;
    if passes_read(q, p, false) then
      cover "NAK passed a missing Read response" true;
      passed_read(q);
      return;
    end;
    switch k
    case RS_NAK_SEQ:
      -- The responder sends one NAK per gap, so a second NAK at the PSN of
      -- the last NAK rewind is a copy. Acting on it could rewind behind a
      -- responder that has since moved on.
      if !isundefined(r.nak_psn) then
        if p = r.nak_psn then
          cover "copy of a sequence NAK dropped" true;
          return;
        end;
      end;
      sequence_error(q, bound(q, p));
      if r.state = QS_RTS then r.nak_psn := p; end;
    case RS_NAK_RNR:
      -- rewound at once, so a waiting QP holds no credits
      cover "RNR NAK" true;
      ack_before(q, bound(q, p));
      rewind(q, r.una);
      r.state := QS_RNR_WAIT;
    case RS_NAK_ACCESS:
      cover "QP moved to error by a NAK" true;
      ack_before(q, bound(q, p));
      to_error(q);
    else
      error "unexpected NAK kind";
    endswitch;
  end;
end;

procedure receive_rsp(q: qp_t; m: rsp_t);
begin
  if req[q].state = QS_ERROR then return; end;
  switch m.kind
  case RS_ACK:
    on_ack(q, m.psn);
  case RS_READ:
    on_read_rsp(q, m.psn, m.pos);
  else
    on_nak(q, m.kind, m.psn);
  endswitch;
end;

-- =============================================================================
-- Responder
-- =============================================================================

-- The responder follows the InfiniBand rules: one sequence NAK per gap,
-- duplicates acknowledged with its newest PSN, and a duplicate Read served
-- only inside the Read request it repeats.

function epsn(q: qp_t): psn_t;
begin
  return add(start(q), rsp[q].accepted);
end;

procedure accept(q: qp_t; m: pkt_t);
begin
  alias s: rsp[q] do
    assert m.pos = s.accepted "packet carries bytes of another PSN";
    s.nak_sent := false;
    if m.kind = PK_SEND then
      s.accepted := s.accepted + 1;
      s.ack_owed := true;
    else
      assert s.reads < NRD "responder read table full";
      s.read[s.reads].first := m.psn;
      s.read[s.reads].last := add(m.psn, m.n - 1);
      s.read[s.reads].pos := m.pos;
      s.reads := s.reads + 1;
      s.work := m.n;
      s.work_psn := m.psn;
      s.work_pos := m.pos;
      s.accepted := s.accepted + m.n;
    end;
  end;
end;

procedure duplicate(q: qp_t; m: pkt_t);
var found: boolean;
begin
  alias s: rsp[q] do
    if m.kind = PK_SEND then
      s.ack_owed := true;
      return;
    end;
    found := false;
    for i := 0 to NRD - 1 do
      if !found & i < s.reads then
        alias d: s.read[i] do
          if dist(d.first, m.psn) <= dist(d.first, d.last) then
            found := true;
            assert dist(d.first, add(m.psn, m.n - 1)) <= dist(d.first, d.last)
              "duplicate Read reaches past its original request";
            assert m.pos = d.pos + dist(d.first, m.psn) "duplicate Read asks for other bytes";
          end;
        end;
      end;
    end;
    assert found "duplicate Read matches no earlier request";
    s.work := m.n;
    s.work_psn := m.psn;
    s.work_pos := m.pos;
  end;
end;

procedure receive_pkt(q: qp_t; m: pkt_t);
var d: psn_t;
begin
  alias s: rsp[q] do
    if s.dead then return; end;
    d := dist(epsn(q), m.psn);
    if d = 0 then
      accept(q, m);
    elsif d < HALF then
      -- model sizing: a packet ahead of ePSN must also be ahead in the stream
      assert m.pos > s.accepted "PSN space too small for this model";
      if !s.nak_sent then
        send_rsp(q, RS_NAK_SEQ, epsn(q), 0);
        s.nak_sent := true;
        s.ack_owed := false;
      end;
    else
      assert m.pos < s.accepted "PSN space too small for this model";
      duplicate(q, m);
    end;
  end;
end;

-- A timeout is early unless nothing is in flight anywhere and the QP cannot
-- send, because a real timeout outlasts a round trip.
function quiet(q: qp_t): boolean;
begin
  if req[q].state = QS_RTS & req[q].send_wqe < NW & free > 0 then return false; end;
  for k: qp_t do
    if wire[k].count > 0 | back[k].count > 0 | rsp[k].ack_owed | rsp[k].work > 0 then
      return false;
    end;
  end;
  return true;
end;

-- =============================================================================
-- Start state
-- =============================================================================

startstate
begin
  free := CREDITS;
  faults := 0;
  for q: qp_t do hits[q] := 0; end;
  for q: qp_t do
    alias r: req[q] do
      r.state := QS_RTS;
      r.live := start(q);
      r.send_wqe := 0;
      r.send_ofs := 0;
      r.una := start(q);
      r.count := 0;
      undefine r.entries;
      r.ignore := false;
      r.replay := false;
      undefine r.horizon;
      undefine r.nak_psn;
      r.retry := RETRY;
      r.done_wqe := 0;
      for k: 0..NPOS-1 do r.got[k] := false; end;
    end;
    alias s: rsp[q] do
      s.accepted := 0;
      s.nak_sent := false;
      s.ack_owed := false;
      s.dead := false;
      s.reads := 0;
      undefine s.read;
      s.work := 0;
      undefine s.work_psn;
      undefine s.work_pos;
    end;
    wire[q].count := 0;
    undefine wire[q].msg;
    back[q].count := 0;
    undefine back[q].msg;
  end;
end;

-- =============================================================================
-- Requester rules
-- =============================================================================

ruleset q: qp_t do

  -- one packet or one Read request per rule
  rule "issue"
    req[q].state = QS_RTS & req[q].send_wqe < NW & free > 0 & wire[q].count < CHAN
  ==>
  var w: wqe_t;
  var n: len_t;
  var extra: len_t;
  begin
    alias r: req[q] do
      w := r.send_wqe;
      free := free - 1;
      if op(q, w) = OP_READ then
        extra := len(q, w) - r.send_ofs - 1;
        if extra > free then extra := free; end;

        -- Below the replay horizon the responder may hold the original
        -- requests, and a repeat must not reach past the one it repeats.
        if r.replay then
          if !at_or_past(r.live, r.horizon) then
            cover "repeated Read cut to one response" extra > 0;
            extra := 0;
          end;
        end;
        free := free - extra;
        n := 1 + extra;
      else
        n := 1;
      end;
      if op(q, w) = OP_READ then
        send_pkt(q, PK_READ, r.live, base(q, w) + r.send_ofs, n);
      else
        send_pkt(q, PK_SEND, r.live, base(q, w) + r.send_ofs, 0);
      end;

      -- issue record: a new message appends, a further Read request extends
      if r.send_ofs = 0 then
        r.entries[r.count].wqe := w;
        r.entries[r.count].first := r.live;
        if op(q, w) = OP_READ then
          r.entries[r.count].last := add(r.live, n - 1);
          r.entries[r.count].done := n = len(q, w);
        else
          r.entries[r.count].last := add(r.live, len(q, w) - 1);
          r.entries[r.count].done := true;
        end;
        r.count := r.count + 1;
      elsif op(q, w) = OP_READ then
        alias t: r.entries[r.count - 1] do
          cover "Read sent as further requests" true;
          assert t.wqe = w "Read extension of another message";
          t.last := add(r.live, n - 1);
          t.done := r.send_ofs + n = len(q, w);
        end;
      end;

      r.live := add(r.live, n);
      if r.send_ofs + n = len(q, w) then
        r.send_wqe := w + 1;
        r.send_ofs := 0;
      else
        r.send_ofs := r.send_ofs + n;
      end;
    end;
  end;

  rule "response arrives"
    back[q].count > 0
  ==>
  var m: rsp_t;
  begin
    m := back[q].msg[0];
    drop_rsp(q, 0);
    receive_rsp(q, m);
  end;

  -- A timeout with traffic still in flight is early and counts as a fault.
  rule "ACK timeout"
    req[q].state = QS_RTS & req[q].una != req[q].live & (quiet(q) | faults < FAULTS)
  ==>
  begin
    if !quiet(q) then fault(q); end;
    alias r: req[q] do
      if r.retry = 0 then
        retries_out(q);
      else
        r.retry := r.retry - 1;
        start_replay(q);
        r.ignore := true;
        rewind(q, r.una);
      end;
    end;
  end;

  -- The RNR delay is taken to outlast the records already on their way back.
  rule "RNR delay expires"
    req[q].state = QS_RNR_WAIT & back[q].count = 0
  ==>
  begin
    req[q].state := QS_RTS;
  end;

endruleset;

-- =============================================================================
-- Responder rules
-- =============================================================================

ruleset q: qp_t do

  -- requests are taken only once earlier Read responses are out, as in order
  rule "packet arrives"
    wire[q].count > 0 & rsp[q].work = 0 & back[q].count < CHAN
  ==>
  var m: pkt_t;
  begin
    m := wire[q].msg[0];
    drop_pkt(q, 0);
    receive_pkt(q, m);
  end;

  rule "RNR NAK"
    wire[q].count > 0 & rsp[q].work = 0 & back[q].count < CHAN & faults < FAULTS
    & !rsp[q].dead & wire[q].msg[0].psn = epsn(q) & wire[q].msg[0].kind = PK_SEND
    & op(q, 1) = OP_SEND & wire[q].msg[0].pos = base(q, 1)
  ==>
  begin
    fault(q);
    drop_pkt(q, 0);
    send_rsp(q, RS_NAK_RNR, epsn(q), 0);
    rsp[q].nak_sent := true;
    rsp[q].ack_owed := false;
  end;

  rule "remote access error"
    wire[q].count > 0 & rsp[q].work = 0 & back[q].count < CHAN & faults < FAULTS
    & !rsp[q].dead & wire[q].msg[0].psn = epsn(q)
  ==>
  begin
    fault(q);
    drop_pkt(q, 0);
    send_rsp(q, RS_NAK_ACCESS, epsn(q), 0);
    rsp[q].dead := true;
    rsp[q].ack_owed := false;
  end;

  rule "Read response"
    rsp[q].work > 0 & back[q].count < CHAN
  ==>
  begin
    alias s: rsp[q] do
      send_rsp(q, RS_READ, s.work_psn, s.work_pos);
      s.work := s.work - 1;
      if s.work = 0 then
        undefine s.work_psn;
        undefine s.work_pos;
      else
        s.work_psn := add(s.work_psn, 1);
        s.work_pos := s.work_pos + 1;
      end;
    end;
  end;

  rule "ACK"
    rsp[q].ack_owed & rsp[q].work = 0 & back[q].count < CHAN
  ==>
  begin
    send_rsp(q, RS_ACK, add(epsn(q), PSNS - 1), 0);
    rsp[q].ack_owed := false;
  end;

endruleset;

-- =============================================================================
-- Network faults
-- =============================================================================

ruleset q: qp_t; i: 0..CHAN-1 do

  rule "packet lost"
    faults < FAULTS & i < wire[q].count
  ==>
  begin
    fault(q);
    drop_pkt(q, i);
  end;

  rule "response lost"
    faults < FAULTS & i < back[q].count
  ==>
  begin
    fault(q);
    drop_rsp(q, i);
  end;

endruleset;

ruleset q: qp_t do

  rule "packet duplicated"
    faults < FAULTS & wire[q].count > 0 & wire[q].count < CHAN
  ==>
  begin
    fault(q);
    alias c: wire[q] do
      for j := CHAN - 1 to 1 by -1 do
        if j <= c.count then c.msg[j] := c.msg[j - 1]; end;
      end;
      c.count := c.count + 1;
    end;
  end;

  rule "response duplicated"
    faults < FAULTS & back[q].count > 0 & back[q].count < CHAN
  ==>
  begin
    fault(q);
    alias c: back[q] do
      for j := CHAN - 1 to 1 by -1 do
        if j <= c.count then c.msg[j] := c.msg[j - 1]; end;
      end;
      c.count := c.count + 1;
    end;
  end;

endruleset;

-- =============================================================================
-- Properties
-- =============================================================================

invariant "credits conserved"
  free + outstanding(0) + outstanding(1) = CREDITS;

invariant "completions behind the send state"
  forall q: qp_t do req[q].done_wqe <= req[q].send_wqe | req[q].state = QS_ERROR end;

liveness "every WQE completes"
  forall q: qp_t do req[q].done_wqe = NW end;
