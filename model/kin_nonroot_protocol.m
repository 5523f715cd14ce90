-- =============================================================================
-- kin_nonroot_protocol.m : non-root chunk recovery with its parent
-- =============================================================================

-- One chunk of one group at a non-root engine with two hosts as children and
-- a parent engine acting as a one-child root.  The retained partial is one
-- buffer that the parent's result overwrites while it lands.  A run suffers
-- up to three disturbances, each a loss, a duplicate, or a late error on the
-- parent's result.  The parent may refuse the first copy of the partial for
-- space up to twice and answers each refusal with a retry notice, which marks
-- the partial for a resend once the resend delay has passed.  Hosts
-- retransmit whenever no copy of their own contribution and no result for
-- them is on its way, so retransmissions go on while upward jobs run.

-- =============================================================================
-- Sizes
-- =============================================================================

const
  CHILDREN  : 2;
  NET_SLOTS : 4;
  JOB_SLOTS : 2;
  FAULTS    : 3;
  REFUSALS  : 2;

-- =============================================================================
-- Types
-- =============================================================================

type
  child_t   : 0..CHILDREN-1;
  net_t     : 0..NET_SLOTS-1;
  job_idx_t : 0..JOB_SLOTS-1;
  fault_t   : 0..FAULTS;
  refuse_t  : 0..REFUSALS;

  -- UP is a contribution or partial, DOWN a result, NOTICE a retry notice
  kind_t    : enum { UP, DOWN, NOTICE };
  -- where a packet goes: the engine from a host, a host, the parent, the
  -- engine from the parent
  dest_t    : enum { TO_ENGINE, TO_HOST, TO_PARENT, FROM_PARENT };
  state_t   : enum { COLLECT, DISCARD, PARTIAL, OVERWRITE, FINAL };
  buffer_t  : enum { EMPTY, HOLDS_PARTIAL, MIXED, HOLDS_RESULT };
  phase_t   : enum { QUEUED, RUNNING };

  message_t : record
    kind  : kind_t;
    dest  : dest_t;
    child : child_t;
    good  : boolean;
  end;

  job_rec_t : record
    phase  : phase_t;
    -- the buffer as the job found it when it started reading
    seen   : buffer_t;
    -- a resend that a retransmission queued once the spacing had passed
    spaced : boolean;
  end;

-- =============================================================================
-- State
-- =============================================================================

var
  net        : array [net_t] of message_t;
  used       : array [net_t] of boolean;
  state      : state_t;
  buffer     : buffer_t;
  stored     : array [child_t] of boolean;
  job        : array [job_idx_t] of job_rec_t;
  job_used   : array [job_idx_t] of boolean;
  multicast  : array [child_t] of boolean;
  held       : array [child_t] of boolean;
  parent_got : boolean;
  marked     : boolean;
  -- the resend spacing has passed since the last resend
  spaced     : boolean;
  -- no resend since the send-up
  first      : boolean;
  refusals   : refuse_t;
  faults     : fault_t;

-- =============================================================================
-- Helpers
-- =============================================================================

procedure send(kind : kind_t; dest : dest_t; child : child_t; good : boolean);
var placed : boolean;
begin
  placed := false;
  for i : net_t do
    if !placed & !used[i] then
      net[i].kind  := kind;
      net[i].dest  := dest;
      net[i].child := child;
      net[i].good  := good;
      used[i]      := true;
      placed       := true;
    end;
  end;
  -- A full network loses the packet, which counts as a disturbance
  if !placed then
    if faults = FAULTS then
      error "network full with no disturbance left";
    end;
    faults := faults + 1;
  end;
end;

procedure clear_slot(i : net_t);
begin
  used[i] := false;
  undefine net[i];
end;

function in_flight(kind : kind_t; dest : dest_t; child : child_t) : boolean;
begin
  for i : net_t do
    if used[i] & net[i].kind = kind & net[i].dest = dest & net[i].child = child then
      return true;
    end;
  end;
  return false;
end;

-- Egress and the hosts wait for a free place, as for a credit
function net_free() : boolean;
begin
  for i : net_t do
    if !used[i] then
      return true;
    end;
  end;
  return false;
end;

function up_job_busy() : boolean;
begin
  for j : job_idx_t do
    if job_used[j] then
      return true;
    end;
  end;
  return false;
end;

function spaced_job_busy() : boolean;
begin
  for j : job_idx_t do
    if job_used[j] & job[j].spaced then
      return true;
    end;
  end;
  return false;
end;

-- Slot 0 holds the oldest job.  Jobs start and end in queue order, as the
-- copies of one partial leave on one port.
procedure queue_up_job(spaced_resend : boolean);
var placed : boolean;
begin
  placed := false;
  for j : job_idx_t do
    if !placed & !job_used[j] then
      job_used[j]    := true;
      job[j].phase   := QUEUED;
      job[j].spaced  := spaced_resend;
      undefine job[j].seen;
      placed         := true;
    end;
  end;
  -- A full queue queues nothing, and the next retransmission asks again
end;

-- =============================================================================
-- Start
-- =============================================================================

startstate "install"
begin
  for i : net_t do
    clear_slot(i);
  end;
  state  := COLLECT;
  buffer := EMPTY;
  for c : child_t do
    stored[c]    := false;
    multicast[c] := false;
    held[c]      := false;
    send(UP, TO_ENGINE, c, true);
  end;
  for j : job_idx_t do
    job_used[j] := false;
    undefine job[j];
  end;
  parent_got := false;
  marked     := false;
  undefine spaced;
  undefine first;
  refusals   := REFUSALS;
  faults     := 0;
end;

-- =============================================================================
-- Network: delivery, loss and duplication
-- =============================================================================

ruleset i : net_t do
  rule "lose"
    used[i] & faults < FAULTS
  ==>
    clear_slot(i);
    faults := faults + 1;
  end;

  rule "duplicate"
    used[i] & faults < FAULTS & net_free()
  ==>
    faults := faults + 1;
    send(net[i].kind, net[i].dest, net[i].child, net[i].good);
  end;

  -- Contribution from a host
  rule "engine takes a contribution"
    used[i] & net[i].dest = TO_ENGINE
  ==>
  var c : child_t;
  begin
    c := net[i].child;
    clear_slot(i);
    switch state
    case COLLECT:
      if !stored[c] then
        stored[c] := true;
        if forall d : child_t do stored[d] end then
          -- issue, reduction and result beat 0 are one step, and the first
          -- resend is not held back
          state  := PARTIAL;
          buffer := HOLDS_PARTIAL;
          spaced := true;
          first  := true;
          queue_up_job(false);
        end;
      end;
    case PARTIAL:
      -- retransmission: resend the partial, one at a time and spaced
      if !up_job_busy() & spaced then
        queue_up_job(!first);
        spaced := false;
        first  := false;
      end;
    case FINAL:
      -- retransmission: replay the result to this host
      send(DOWN, TO_HOST, c, true);
    else
      -- discarding, or the result is landing: dropped
    end;
  end;

  -- Partial at the parent, a one-child root
  rule "parent takes a partial"
    used[i] & net[i].dest = TO_PARENT
  ==>
  begin
    if !net[i].good then
      error "parent received a half-overwritten partial";
    end;
    clear_slot(i);
    parent_got := true;
    send(DOWN, FROM_PARENT, 0, true);
  end;

  -- The parent's pool is full: the first copy is refused with a notice
  rule "parent refuses a partial"
    used[i] & net[i].dest = TO_PARENT & !parent_got & refusals > 0
  ==>
  begin
    if !net[i].good then
      error "parent received a half-overwritten partial";
    end;
    clear_slot(i);
    refusals := refusals - 1;
    send(NOTICE, FROM_PARENT, 0, true);
  end;

  -- Parent's result at the engine, refused under an upward job
  rule "engine takes the parent's result"
    used[i] & net[i].dest = FROM_PARENT & net[i].kind = DOWN
  ==>
  begin
    clear_slot(i);
    if state = PARTIAL & !up_job_busy() then
      state  := OVERWRITE;
      buffer := MIXED;
      undefine spaced;
      undefine first;
    elsif state = PARTIAL & spaced_job_busy() then
      error "parent's result refused under a spaced resend";
    end;
  end;

  -- A notice is taken only with the partial sent up and no result of the
  -- parent landing or final.  One that finds the partial marked is a
  -- duplicate, and any other is unexpected.
  rule "engine takes a notice"
    used[i] & net[i].dest = FROM_PARENT & net[i].kind = NOTICE
  ==>
  begin
    clear_slot(i);
    if state = PARTIAL & !marked then
      marked := true;
    end;
  end;

  -- Result at a host
  rule "host takes a result"
    used[i] & net[i].dest = TO_HOST
  ==>
  var c : child_t;
  begin
    c := net[i].child;
    clear_slot(i);
    held[c] := true;
  end;
end;

-- =============================================================================
-- Engine: result landing, upward jobs, multicast
-- =============================================================================

-- The resend delay has passed.  The resend is queued only if the entry still
-- holds the partial sent up with no result of the parent landing or final.
rule "resend delay passes"
  marked
==>
  marked := false;
  if state = PARTIAL then
    spaced := false;
    first  := false;
    queue_up_job(false);
  end;
end;

-- The spacing of resends is longer than the parent takes to answer a copy,
-- so it passes only once no copy and no answer is on its way
rule "resend spacing passes"
  state = PARTIAL & !spaced & !up_job_busy() & !in_flight(UP, TO_PARENT, 0) &
  !in_flight(DOWN, FROM_PARENT, 0)
==>
  spaced := true;
end;

rule "result lands clean"
  state = OVERWRITE
==>
  state  := FINAL;
  buffer := HOLDS_RESULT;
  for c : child_t do
    multicast[c] := true;
  end;
end;

-- A late error on the parent's result discards the chunk
rule "result fails on tlast"
  state = OVERWRITE & faults < FAULTS
==>
  faults := faults + 1;
  state  := DISCARD;
  undefine spaced;
  undefine first;
end;

rule "discard ends"
  state = DISCARD & !up_job_busy()
==>
  state  := COLLECT;
  buffer := EMPTY;
  for c : child_t do
    stored[c] := false;
  end;
end;

ruleset j : job_idx_t do
  rule "upward job starts"
    job_used[j] & job[j].phase = QUEUED & (j = 0 | job[0].phase = RUNNING)
  ==>
    job[j].phase := RUNNING;
    job[j].seen  := buffer;
  end;
end;

rule "upward job ends"
  job_used[0] & job[0].phase = RUNNING & net_free()
==>
  -- the partial read is whole only if the buffer held it throughout
  send(UP, TO_PARENT, 0, job[0].seen = HOLDS_PARTIAL & buffer = HOLDS_PARTIAL);
  for j : job_idx_t do
    if j < JOB_SLOTS - 1 then
      job_used[j] := job_used[j + 1];
      job[j]      := job[j + 1];
    end;
  end;
  job_used[JOB_SLOTS - 1] := false;
  undefine job[JOB_SLOTS - 1];
end;

ruleset c : child_t do
  rule "multicast copy"
    multicast[c] & net_free()
  ==>
    multicast[c] := false;
    send(DOWN, TO_HOST, c, true);
  end;

  -- A host retransmits while it has no result and no copy of its own on its
  -- way, also while the engine's upward jobs run and answers are on their way
  rule "host retransmits"
    !held[c] & !multicast[c] & !in_flight(UP, TO_ENGINE, c) & !in_flight(DOWN, TO_HOST, c) &
    state != OVERWRITE & net_free()
  ==>
    send(UP, TO_ENGINE, c, true);
  end;
end;

-- =============================================================================
-- Properties
-- =============================================================================

invariant "a result is held only after it became final"
  forall c : child_t do held[c] -> parent_got end;

liveness "host 0 gets the result"
  held[0];

liveness "host 1 gets the result"
  held[1];
