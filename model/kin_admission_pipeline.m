-- =============================================================================
-- kin_admission_pipeline.m : admission and tracker pipeline, cycle by cycle
-- =============================================================================

-- One group of two children with four entries and a window of two.  Chunks 2
-- to 4 are sent.  Entries 0 and 1 start as the done chunks 0 and 1, so every
-- chunk releases a real predecessor and entry 0 is reused for chunk 4.
-- Each rule firing is one clock cycle.  Lane 0 carries an internal operation
-- or a header, lane 1 a header.  Stage 1 reads the entry, stage 2 computes,
-- stage 3 writes.  A stage 1 read takes the value of the youngest write to
-- the same entry that is in stage 2 or stage 3 of either lane.

-- =============================================================================
-- Sizes
-- =============================================================================

const
  CHILDREN   : 2;
  ENTRIES    : 4;
  WINDOW     : 2;
  FIRST      : 2;
  LAST       : 4;
  TOP_SEQ    : 6;
  PENDING    : 6;
  EXTRA      : 1;
  HEADERS    : 16;

-- =============================================================================
-- Types
-- =============================================================================

type
  seq_t     : 0..TOP_SEQ;
  child_t   : 0..CHILDREN-1;
  entry_t   : 0..ENTRIES-1;
  lane_t    : 0..1;
  pend_t    : 0..PENDING-1;
  header_t  : 0..HEADERS-1;
  extra_t   : 0..EXTRA;
  next_t    : FIRST..LAST+1;
  admits_t  : 0..2;

  state_t   : enum { COLLECT, REDUCE, FINAL, DONE };
  count_t   : enum { COUNT_NONE, COUNT_A, COUNT_B };
  op_t      : enum { CONTRIB, ACK, RELEASE, ISSUE, COMPLETE, DISCARD, ACKFREE };
  outcome_t : enum { ADMIT, DUPLICATE, STALE, COUNT_DROP, REPLAY, ACKED,
                     ACK_DROP, APPLIED, IGNORED, BAD_OP };

  entry_rec_t : record
    seq    : seq_t;
    state  : state_t;
    seen   : array [child_t] of boolean;
    stored : array [child_t] of boolean;
    acked  : array [child_t] of boolean;
    count  : count_t;
  end;

  request_t : record
    op    : op_t;
    entry : entry_t;
    seq   : seq_t;
    child : child_t;
    count : count_t;
  end;

  -- read and value are the pipeline's own data, after is the entry as a
  -- one-at-a-time tracker leaves it
  stage_t : record
    req    : request_t;
    read   : entry_rec_t;
    value  : entry_rec_t;
    after  : entry_rec_t;
  end;

  pending_t : record
    op    : op_t;
    entry : entry_t;
    seq   : seq_t;
  end;

-- =============================================================================
-- State
-- =============================================================================

var
  ram      : array [entry_t] of entry_rec_t;
  stage2   : array [lane_t] of stage_t;
  stage3   : array [lane_t] of stage_t;
  pending  : array [pend_t] of pending_t;

  -- reference tracker and environment
  golden   : array [entry_t] of entry_rec_t;
  next_seq : array [child_t] of next_t;
  extra    : extra_t;
  bad_used : boolean;
  swept    : boolean;
  admits   : array [entry_t] of array [child_t] of admits_t;
  released : array [seq_t] of boolean;

-- =============================================================================
-- Entry rules
-- =============================================================================

function all_seen(v : entry_rec_t) : boolean;
begin
  return forall c : child_t do v.seen[c] end;
end;

function all_stored(v : entry_rec_t) : boolean;
begin
  return forall c : child_t do v.stored[c] end;
end;

function all_acked(v : entry_rec_t) : boolean;
begin
  return forall c : child_t do v.acked[c] end;
end;

procedure clear_bits(var v : entry_rec_t);
begin
  for c : child_t do
    v.seen[c]   := false;
    v.stored[c] := false;
    v.acked[c]  := false;
  end;
  v.count := COUNT_NONE;
end;

-- One request applied to one entry value
procedure apply(r : request_t; var v : entry_rec_t; var out : outcome_t);
begin
  switch r.op
  case CONTRIB:
    if v.seq != r.seq then
      assert r.seq < v.seq "overrun from a child that keeps the window";
      out := STALE;
      return;
    end;
    v.seen[r.child] := true;
    switch v.state
    case COLLECT:
      if v.stored[r.child] then
        out := DUPLICATE;
      elsif v.count != COUNT_NONE & v.count != r.count then
        out := COUNT_DROP;
      else
        v.stored[r.child] := true;
        v.count := r.count;
        out := ADMIT;
      end;
    case FINAL:
      out := REPLAY;
    else
      out := DUPLICATE;
    end;

  case ACK:
    if v.seq = r.seq & v.state = FINAL then
      v.acked[r.child] := true;
      out := ACKED;
    else
      out := ACK_DROP;
    end;

  case RELEASE:
    if v.seq = r.seq & (v.state = FINAL | v.state = DONE) then
      v.seq   := r.seq + ENTRIES;
      v.state := COLLECT;
      clear_bits(v);
      out := APPLIED;
    else
      out := BAD_OP;
    end;

  case ISSUE:
    if v.seq = r.seq & v.state = COLLECT & all_stored(v) then
      v.state := REDUCE;
      out := APPLIED;
    else
      out := IGNORED;
    end;

  case COMPLETE:
    if v.seq = r.seq & v.state = REDUCE then
      v.state := FINAL;
      for c : child_t do
        v.stored[c] := false;
      end;
      out := APPLIED;
    else
      out := BAD_OP;
    end;

  case DISCARD:
    if v.seq = r.seq & v.state = COLLECT then
      for c : child_t do
        v.stored[c] := false;
      end;
      v.count := COUNT_NONE;
      out := APPLIED;
    else
      out := IGNORED;
    end;

  case ACKFREE:
    if v.seq = r.seq & v.state = FINAL & all_acked(v) then
      v.state := DONE;
      out := APPLIED;
    else
      out := IGNORED;
    end;
  end;
end;

-- =============================================================================
-- Internal operation queue
-- =============================================================================

function op_code(o : op_t) : 0..6;
begin
  switch o
  case CONTRIB:  return 0;
  case ACK:      return 1;
  case RELEASE:  return 2;
  case ISSUE:    return 3;
  case COMPLETE: return 4;
  case DISCARD:  return 5;
  else           return 6;
  end;
end;

function pend_key(p : pending_t) : 0..511;
begin
  if isundefined(p.op) then
    return 511;
  end;
  return (op_code(p.op) * ENTRIES + p.entry) * (TOP_SEQ + 1) + p.seq;
end;

procedure pend_sort();
var t : pending_t;
begin
  for i : pend_t do
    for j : pend_t do
      if j < PENDING - 1 then
        if pend_key(pending[j]) > pend_key(pending[j + 1]) then
          t := pending[j];
          pending[j] := pending[j + 1];
          pending[j + 1] := t;
        end;
      end;
    end;
  end;
end;

function pend_free() : boolean;
begin
  return isundefined(pending[PENDING - 1].op);
end;

-- Lane 0 takes a waiting internal operation ahead of any header
function pend_open() : boolean;
begin
  return isundefined(pending[0].op);
end;

procedure push(o : op_t; x : entry_t; s : seq_t);
begin
  assert pend_free() "internal operation queue overflow";
  pending[PENDING - 1].op    := o;
  pending[PENDING - 1].entry := x;
  pending[PENDING - 1].seq   := s;
  pend_sort();
end;

-- =============================================================================
-- Headers offered by the children
-- =============================================================================

-- Children keep the window and send their chunks in order.  A header is
-- named by its child and a variant, relative to the child's next chunk n:
-- 0 and 1 send n with count A or B, 2 to 5 repeat chunk n - 1 to n - 4, and
-- 6 and 7 acknowledge n - 1 and n - 2.  Repeats, stale copies and repeated
-- acknowledgements draw on a budget of extra headers, and one header in the
-- run may carry a different count.
function h_child(h : header_t) : child_t;
begin
  return h / 8;
end;

function h_variant(h : header_t) : 0..7;
begin
  return h % 8;
end;

function h_back(h : header_t) : 0..4;
begin
  switch h_variant(h)
  case 0, 1: return 0;
  case 2, 6: return 1;
  case 3, 7: return 2;
  case 4:    return 3;
  else       return 4;
  end;
end;

-- Result s is held by the children once its entry is final or released
function result_final(s : seq_t) : boolean;
begin
  alias v : golden[s % ENTRIES] do
    return v.seq > s | (v.seq = s & (v.state = FINAL | v.state = DONE));
  end;
end;

-- 0: free, 1: uses an extra header, 2: uses the odd count, 3: not possible
function cost(h : header_t; n : next_t; ex : extra_t; bad : boolean) : 0..3;
var sq : seq_t;
begin
  if n < FIRST + h_back(h) then
    return 3;
  end;
  sq := n - h_back(h);
  switch h_variant(h)
  case 0, 1:
    if sq > LAST then
      return 3;
    end;
    if !result_final(sq - WINDOW) then
      return 3;
    end;
    if h_variant(h) = 0 then
      return 0;
    end;
    return bad ? 3 : 2;
  case 6, 7:
    if !result_final(sq) then
      return 3;
    end;
    if golden[sq % ENTRIES].seq = sq & !golden[sq % ENTRIES].acked[h_child(h)] then
      return 0;
    end;
    return ex > 0 ? 1 : 3;
  else
    return ex > 0 ? 1 : 3;
  end;
end;

function allowed(h : header_t) : boolean;
begin
  return cost(h, next_seq[h_child(h)], extra, bad_used) != 3;
end;

function h_request(h : header_t; n : next_t) : request_t;
var r : request_t;
begin
  r.seq   := n - h_back(h);
  r.entry := r.seq % ENTRIES;
  r.child := h_child(h);
  switch h_variant(h)
  case 6, 7:
    r.op    := ACK;
    r.count := COUNT_NONE;
  case 1:
    r.op    := CONTRIB;
    r.count := COUNT_B;
  else
    r.op    := CONTRIB;
    r.count := COUNT_A;
  end;
  return r;
end;

-- Second header of a cycle, judged after the first one is taken.  Two
-- requests for one entry never share stage 1: lane 1 waits a cycle.
function pair_allowed(h0 : header_t; h1 : header_t) : boolean;
var n  : array [child_t] of next_t;
    ex : extra_t;
    bd : boolean;
    k  : 0..3;
    r0 : request_t;
    r1 : request_t;
begin
  n  := next_seq;
  ex := extra;
  bd := bad_used;
  k  := cost(h0, n[h_child(h0)], ex, bd);
  if k = 3 then
    return false;
  end;
  if k = 1 then
    ex := ex - 1;
  elsif k = 2 then
    bd := true;
  end;
  r0 := h_request(h0, n[h_child(h0)]);
  if h_back(h0) = 0 then
    n[h_child(h0)] := n[h_child(h0)] + 1;
  end;
  if cost(h1, n[h_child(h1)], ex, bd) = 3 then
    return false;
  end;
  r1 := h_request(h1, n[h_child(h1)]);
  return r1.entry != r0.entry;
end;

function h_entry(h : header_t) : entry_t;
begin
  return (next_seq[h_child(h)] - h_back(h)) % ENTRIES;
end;

-- Takes the header and returns its request
procedure take(h : header_t; var r : request_t);
var k : 0..3;
begin
  k := cost(h, next_seq[h_child(h)], extra, bad_used);
  assert k != 3 "header a child cannot send";
  if k = 1 then
    extra := extra - 1;
  elsif k = 2 then
    bad_used := true;
  end;
  r := h_request(h, next_seq[h_child(h)]);
  if h_back(h) = 0 then
    next_seq[h_child(h)] := next_seq[h_child(h)] + 1;
  end;
end;

-- =============================================================================
-- Pipeline
-- =============================================================================

-- Stage 1 read with forwarding, youngest write first
function forward(x : entry_t; v2 : array [lane_t] of entry_rec_t) : entry_rec_t;
begin
  for k : 0..1 do
    if !isundefined(stage2[1 - k].req.op) then
      if stage2[1 - k].req.entry = x then
        return v2[1 - k];
      end;
    end;
  end;
  for k : 0..1 do
    if !isundefined(stage3[1 - k].req.op) then
      if stage3[1 - k].req.entry = x then
        return stage3[1 - k].value;
      end;
    end;
  end;
  return ram[x];
end;

-- Operations raised by a computed update
procedure raise_ops(r : request_t; old : entry_rec_t; v : entry_rec_t;
                    out : outcome_t);
begin
  if r.op = CONTRIB & out != STALE then
    if !all_seen(old) & all_seen(v) then
      push(RELEASE, (r.seq + ENTRIES - WINDOW) % ENTRIES, r.seq - WINDOW);
    end;
    if out = ADMIT & all_stored(v) then
      push(ISSUE, r.entry, r.seq);
    end;
  end;
  if r.op = ACK & out = ACKED & !all_acked(old) & all_acked(v) then
    push(ACKFREE, r.entry, r.seq);
  end;
  if r.op = ISSUE & out = APPLIED then
    push(COMPLETE, r.entry, r.seq);
  end;
end;

-- Counting and release checks on the pipeline's own decisions
procedure account(r : request_t; out : outcome_t);
begin
  assert out != BAD_OP "internal operation finds its entry in the wrong state";
  if out = ADMIT then
    assert admits[r.entry][r.child] = 0 "contribution counted twice";
    admits[r.entry][r.child] := 1;
  end;
  if out = APPLIED & (r.op = DISCARD | r.op = COMPLETE | r.op = RELEASE) then
    for c : child_t do
      admits[r.entry][c] := 0;
    end;
  end;
  if out = APPLIED & r.op = RELEASE then
    assert !released[r.seq] "chunk released twice";
    released[r.seq] := true;
  end;
end;

-- The lanes of one stage never hold the same entry, so their order carries
-- no meaning and is fixed by entry to merge equal states.
procedure lane_sort();
var t : stage_t;
begin
  if !isundefined(stage2[0].req.op) & !isundefined(stage2[1].req.op) then
    if stage2[0].req.entry > stage2[1].req.entry then
      t := stage2[0];
      stage2[0] := stage2[1];
      stage2[1] := t;
    end;
  elsif isundefined(stage2[0].req.op) & !isundefined(stage2[1].req.op) then
    stage2[0] := stage2[1];
    undefine stage2[1];
  end;
  if !isundefined(stage3[0].req.op) & !isundefined(stage3[1].req.op) then
    if stage3[0].req.entry > stage3[1].req.entry then
      t := stage3[0];
      stage3[0] := stage3[1];
      stage3[1] := t;
    end;
  elsif isundefined(stage3[0].req.op) & !isundefined(stage3[1].req.op) then
    stage3[0] := stage3[1];
    undefine stage3[1];
  end;
end;

procedure cycle(in0 : request_t; use0 : boolean; in1 : request_t;
                use1 : boolean);
var v2  : array [lane_t] of entry_rec_t;
    out : outcome_t;
    s1  : array [lane_t] of stage_t;
    g   : entry_rec_t;
begin
  -- stage 2 compute
  for l : lane_t do
    if !isundefined(stage2[l].req.op) then
      v2[l] := stage2[l].read;
      apply(stage2[l].req, v2[l], out);
      account(stage2[l].req, out);
      raise_ops(stage2[l].req, stage2[l].read, v2[l], out);
    end;
  end;

  -- stage 1 read and reference update, lane 0 first
  undefine s1;
  for l : lane_t do
    if (l = 0 & use0) | (l = 1 & use1) then
      if l = 0 then
        s1[l].req := in0;
      else
        s1[l].req := in1;
      end;
      s1[l].read := forward(s1[l].req.entry, v2);
      g := golden[s1[l].req.entry];
      apply(s1[l].req, g, out);
      assert out != BAD_OP "internal operation finds its entry in the wrong state";
      s1[l].after := g;
      golden[s1[l].req.entry] := g;
    end;
  end;

  -- stage 3 write, lane 1 last
  for l : lane_t do
    if !isundefined(stage3[l].req.op) then
      assert stage3[l].value = stage3[l].after "update lost: write misses an earlier write";
      ram[stage3[l].req.entry] := stage3[l].value;
    end;
  end;

  -- advance
  for l : lane_t do
    if isundefined(stage2[l].req.op) then
      undefine stage3[l];
    else
      stage3[l].req    := stage2[l].req;
      stage3[l].value  := v2[l];
      stage3[l].after  := stage2[l].after;
      undefine stage3[l].read;
    end;
    stage2[l] := s1[l];
  end;
  lane_sort();
end;

-- =============================================================================
-- Start state
-- =============================================================================

startstate "install"
begin
  for x : entry_t do
    if x < FIRST then
      ram[x].seq   := x;
      ram[x].state := DONE;
    else
      ram[x].seq   := x;
      ram[x].state := COLLECT;
    end;
    clear_bits(ram[x]);
  end;
  golden := ram;
  undefine stage2;
  undefine stage3;
  undefine pending;
  for c : child_t do
    next_seq[c] := FIRST;
    for x : entry_t do
      admits[x][c] := 0;
    end;
  end;
  for s : seq_t do
    released[s] := s < FIRST - WINDOW;
  end;
  extra    := EXTRA;
  bad_used := false;
  swept    := false;
end;

-- =============================================================================
-- Clock
-- =============================================================================

rule "idle cycle"
  pend_open()
==>
var none : request_t;
begin
  undefine none;
  cycle(none, false, none, false);
end;

ruleset h0 : header_t do
  rule "one header"
    pend_open() & allowed(h0)
  ==>
  var none : request_t;
      r0   : request_t;
  begin
    undefine none;
    take(h0, r0);
    cycle(r0, true, none, false);
  end;
end;

ruleset h0 : header_t; h1 : header_t do
  rule "two headers"
    pend_open() & pair_allowed(h0, h1)
  ==>
  var r0 : request_t;
      r1 : request_t;
  begin
    take(h0, r0);
    take(h1, r1);
    cycle(r0, true, r1, true);
  end;
end;

-- Chunk s issues only after the release of chunk s - 2 has entered the
-- pipeline, or chunk s + 2 can reach an entry still serving s - 2.
function ready_op(p : pend_t) : boolean;
begin
  if isundefined(pending[p].op) then
    return false;
  end;
  if pending[p].op != ISSUE then
    return true;
  end;
  return !exists q : pend_t do
            !isundefined(pending[q].op) & pending[q].op = RELEASE
            & pending[q].seq + WINDOW = pending[p].seq
          end;
end;

function op_request(p : pend_t) : request_t;
var r : request_t;
begin
  r.op    := pending[p].op;
  r.entry := pending[p].entry;
  r.seq   := pending[p].seq;
  r.child := 0;
  r.count := COUNT_NONE;
  return r;
end;

procedure pop(p : pend_t);
begin
  undefine pending[p];
  pend_sort();
end;

ruleset p : pend_t do
  rule "internal operation"
    ready_op(p)
  ==>
  var none : request_t;
      r0   : request_t;
  begin
    undefine none;
    r0 := op_request(p);
    pop(p);
    cycle(r0, true, none, false);
  end;

  ruleset h1 : header_t do
    rule "internal operation and header"
      ready_op(p) & allowed(h1)
      & pending[p].entry != h_entry(h1)
    ==>
    var r0 : request_t;
        r1 : request_t;
    begin
      r0 := op_request(p);
      pop(p);
      take(h1, r1);
      cycle(r0, true, r1, true);
    end;
  end;
end;

-- The timeout sweep reads the state array directly, without forwarding
ruleset x : entry_t do
  rule "sweep raises discard"
    !swept & ram[x].state = COLLECT
    & (exists c : child_t do ram[x].stored[c] end) & pend_free()
  ==>
  begin
    swept := true;
    push(DISCARD, x, ram[x].seq);
  end;
end;

-- =============================================================================
-- Properties
-- =============================================================================

invariant "entry without a write in flight matches the one-at-a-time tracker"
  forall x : entry_t do
    (exists l : lane_t do
       (!isundefined(stage2[l].req.op) & stage2[l].req.entry = x)
       | (!isundefined(stage3[l].req.op) & stage3[l].req.entry = x)
     end)
    | ram[x] = golden[x]
  end;
