-- mirroring engine completion protocol

const
  IDS: 2;
  WRITES: 2;
  LINK_DOWNS: 1;
  HANGS: 1;
  CTRL_WRITES: 2;
  COPIES: 1;

type
  id_t: 0..IDS-1;
  write_t: 0..WRITES-1;
  count_t: 0..WRITES;
  value_t: 0..IDS*WRITES;

  state_t: enum { OFF, SYNC, BROKEN };
  treatment_t: enum { PLAIN, MIRRORED, UNMIRRORED_BROKEN };
  phase_t: enum { WAITING, OUTSTANDING, ANSWERED };
  link_status_t: enum { LINK_WAIT, LINK_OKAY, LINK_ERROR, LINK_FAILED };
  link_resp_t: enum { RESP_OKAY, RESP_ERROR_WRITTEN, RESP_ERROR_LOST };
  cause_t: enum { CAUSE_NONE, CAUSE_TIMEOUT_0, CAUSE_TIMEOUT_1, CAUSE_LINK_DOWN };

  -- one write of the bridge, with its completion slot and what the sides did
  slot_t: record
    phase: phase_t;
    treatment: treatment_t;
    fabric_in: boolean;
    link: link_status_t;
    burst_done: boolean;
    cut: boolean;
    partner_okay: boolean;
  end;

var
  -- engine
  state_q: state_t;
  owed: array [id_t] of count_t;
  slot: array [id_t] of array [write_t] of slot_t;
  exited: array [id_t] of count_t;
  answered: array [id_t] of count_t;

  -- link and its controller
  link_up: boolean;
  link_up_q: boolean;
  hung: boolean;

  -- images of the one block, and the write that left the check last
  local_image: value_t;
  partner_image: value_t;
  last_exit: value_t;

  -- what the environment may still do in this run
  link_downs: 0..LINK_DOWNS;
  hangs: 0..HANGS;
  ctrl_writes: 0..CTRL_WRITES;
  copies: 0..COPIES;

-- helpers

function value_of(i: id_t; n: write_t): value_t;
begin
  return i * WRITES + n + 1;
end;

function id_of(v: value_t): id_t;
begin
  return (v - 1) / WRITES;
end;

function write_of(v: value_t): write_t;
begin
  return (v - 1) % WRITES;
end;

function outstanding_other(i: id_t): boolean;
begin
  for k: id_t do
    if k != i then
      for n: write_t do
        if n < exited[k] then
          if slot[k][n].phase = OUTSTANDING then
            return true;
          endif;
        endif;
      endfor;
    endif;
  endfor;
  return false;
end;

function mirrored(i: id_t; n: write_t): boolean;
begin
  return n < exited[i] & slot[i][n].treatment = MIRRORED;
end;

function link_burst_pending(i: id_t; n: write_t): boolean;
begin
  return mirrored(i, n) & !slot[i][n].burst_done;
end;

-- MIRRORED writes whose link B has not been handshaken, owed ones included
function link_outstanding(): 0..IDS*WRITES;
var
  count: 0..IDS*WRITES;
begin
  count := 0;
  for i: id_t do
    for n: write_t do
      if link_burst_pending(i, n) then
        count := count + 1;
      endif;
    endfor;
  endfor;
  return count;
end;

-- the link status is dropped once the write is answered and its burst is back
function link_live(i: id_t; n: write_t): boolean;
begin
  return mirrored(i, n) & !(slot[i][n].phase = ANSWERED & slot[i][n].burst_done);
end;

function link_waiting(i: id_t): boolean;
begin
  for n: write_t do
    if link_live(i, n) then
      if slot[i][n].link = LINK_WAIT then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

function link_head_exists(i: id_t): boolean;
begin
  for n: write_t do
    if link_burst_pending(i, n) then
      return true;
    endif;
  endfor;
  return false;
end;

function link_head(i: id_t): write_t;
begin
  for n: write_t do
    if link_burst_pending(i, n) then
      return n;
    endif;
  endfor;
  error "no link burst in flight";
end;

function complete(i: id_t; n: write_t): boolean;
begin
  return slot[i][n].fabric_in & (slot[i][n].treatment != MIRRORED | slot[i][n].link != LINK_WAIT);
end;

-- failing writes that still wait for their link B, after this step's matching
procedure fail_waiting(i: id_t);
begin
  for n: write_t do
    if link_live(i, n) then
      if slot[i][n].link = LINK_WAIT then
        slot[i][n].link := LINK_FAILED;
        owed[i] := owed[i] + 1;
      endif;
    endif;
  endfor;
end;

procedure break_mirror();
begin
  assert state_q = SYNC "break outside SYNC";
  for i: id_t do
    fail_waiting(i);
  endfor;
  state_q := BROKEN;
end;

procedure timeout(i: id_t);
begin
  fail_waiting(i);
  if state_q = SYNC then
    break_mirror();
  endif;
end;

procedure reset_state();
begin
  state_q := OFF;
  for i: id_t do
    owed[i] := 0;
    exited[i] := 0;
    answered[i] := 0;
    for n: write_t do
      undefine slot[i][n];
      slot[i][n].phase := WAITING;
    endfor;
  endfor;
  link_up := true;
  link_up_q := true;
  hung := false;
  local_image := 0;
  partner_image := 0;
  last_exit := 0;
  link_downs := LINK_DOWNS;
  hangs := HANGS;
  ctrl_writes := CTRL_WRITES;
  copies := COPIES;
end;

-- bridge writes

ruleset i: id_t do
  -- a mirrored write is held while any persistent write of another id is outstanding
  rule "write leaves the overlap check"
    exited[i] < WRITES & !(state_q = SYNC & outstanding_other(i))
  ==>
  var
    n: write_t;
  begin
    n := exited[i];
    slot[i][n].phase := OUTSTANDING;
    slot[i][n].fabric_in := false;
    switch state_q
    case OFF:
      slot[i][n].treatment := PLAIN;
    case SYNC:
      slot[i][n].treatment := MIRRORED;
      slot[i][n].link := LINK_WAIT;
      slot[i][n].burst_done := false;
      slot[i][n].cut := !link_up;
      slot[i][n].partner_okay := false;
    case BROKEN:
      slot[i][n].treatment := UNMIRRORED_BROKEN;
    endswitch;
    exited[i] := exited[i] + 1;
    last_exit := value_of(i, n);
  end;

  rule "fabric protects the oldest write and answers"
    exists n: write_t do n < exited[i] & !slot[i][n].fabric_in endexists
  ==>
  var
    head: write_t;
    found: boolean;
  begin
    found := false;
    for n: write_t do
      if !found & n < exited[i] then
        if !slot[i][n].fabric_in then
          head := n;
          found := true;
        endif;
      endif;
    endfor;
    slot[i][head].fabric_in := true;
    local_image := value_of(i, head);
  end;

  rule "bridge takes b"
    answered[i] < exited[i] & complete(i, answered[i])
  ==>
  var
    n: write_t;
    okay: boolean;
  begin
    n := answered[i];
    assert slot[i][n].phase = OUTSTANDING "b for a write not outstanding";
    switch slot[i][n].treatment
    case PLAIN:
      okay := true;
    case UNMIRRORED_BROKEN:
      okay := false;
    case MIRRORED:
      okay := slot[i][n].link = LINK_OKAY;
    endswitch;
    if okay then
      assert slot[i][n].fabric_in "okay without the local copy";
      if slot[i][n].treatment != PLAIN then
        assert slot[i][n].treatment = MIRRORED "okay for a write left unmirrored in BROKEN";
        assert slot[i][n].partner_okay "okay without the partner copy";
      endif;
    endif;
    slot[i][n].phase := ANSWERED;
    answered[i] := answered[i] + 1;
    if slot[i][n].treatment = MIRRORED then
      if slot[i][n].burst_done then
        undefine slot[i][n].link;
      endif;
      if last_exit != value_of(i, n) then
        undefine slot[i][n].partner_okay;
      endif;
    endif;
  end;
endruleset;

-- link controller and link B matching, alone or in the cycle of a break

ruleset i: id_t; resp: link_resp_t; cause: cause_t do
  rule "link answers the oldest burst"
    !hung & link_head_exists(i)
    & (resp != RESP_OKAY | (link_up & !slot[i][link_head(i)].cut))
    & (cause != CAUSE_TIMEOUT_0 | link_waiting(0))
    & (cause != CAUSE_TIMEOUT_1 | link_waiting(1))
    & (cause != CAUSE_LINK_DOWN | (state_q = SYNC & link_up_q & !link_up))
  ==>
  var
    n: write_t;
    found: boolean;
  begin
    -- controller side
    n := link_head(i);
    slot[i][n].burst_done := true;
    undefine slot[i][n].cut;
    if resp != RESP_ERROR_LOST then
      partner_image := value_of(i, n);
    endif;
    slot[i][n].partner_okay := resp = RESP_OKAY;

    -- engine side, matched before any break of the same cycle
    if owed[i] > 0 then
      assert slot[i][n].link = LINK_FAILED "owed count drops the b of a live write";
      owed[i] := owed[i] - 1;
    else
      found := false;
      for m: write_t do
        if !found & link_live(i, m) then
          if slot[i][m].link = LINK_WAIT then
            assert m = n "link b matched to the wrong write";
            slot[i][m].link := (resp = RESP_OKAY) ? LINK_OKAY : LINK_ERROR;
            found := true;
          endif;
        endif;
      endfor;
      if !found then
        error "unexpected link b";
      endif;
      if resp != RESP_OKAY & state_q = SYNC then
        break_mirror();
      endif;
    endif;

    switch cause
    case CAUSE_NONE:
    case CAUSE_TIMEOUT_0:
      timeout(0);
    case CAUSE_TIMEOUT_1:
      timeout(1);
    case CAUSE_LINK_DOWN:
      link_up_q := false;
      if state_q = SYNC then
        break_mirror();
      endif;
    endswitch;
  end;
endruleset;

ruleset i: id_t do
  rule "timeout"
    link_waiting(i)
  ==>
  begin
    timeout(i);
  end;
endruleset;

rule "link goes down"
  link_up & link_downs > 0
==>
begin
  link_up := false;
  link_downs := link_downs - 1;
  for i: id_t do
    for n: write_t do
      if link_burst_pending(i, n) then
        slot[i][n].cut := true;
      endif;
    endfor;
  endfor;
end;

rule "link comes up"
  !link_up
==>
begin
  link_up := true;
end;

rule "link up registered"
  link_up_q != link_up
==>
begin
  link_up_q := link_up;
  if !link_up_q & state_q = SYNC then
    break_mirror();
  endif;
end;

rule "link controller hangs"
  !hung & hangs > 0
==>
begin
  hung := true;
  hangs := hangs - 1;
end;

-- firmware; a refused write changes nothing and is left out

rule "firmware sets EN"
  ctrl_writes > 0 & state_q = OFF & link_up_q & link_outstanding() = 0
==>
begin
  state_q := SYNC;
  ctrl_writes := ctrl_writes - 1;
end;

rule "firmware clears EN"
  ctrl_writes > 0 & state_q != OFF
==>
begin
  state_q := OFF;
  ctrl_writes := ctrl_writes - 1;
end;

rule "firmware writes RESUME"
  ctrl_writes > 0 & state_q = BROKEN & link_up_q & link_outstanding() = 0
==>
begin
  state_q := SYNC;
  ctrl_writes := ctrl_writes - 1;
end;

-- The copy reads the local block only after every write that left the check
-- before it has been answered, so a late fabric write cannot undo it.
rule "firmware copies the block to the partner"
  copies > 0 & state_q != SYNC
  & forall i: id_t do answered[i] = exited[i] endforall
==>
begin
  partner_image := local_image;
  copies := copies - 1;
end;

rule "all answered"
  forall i: id_t do answered[i] = WRITES endforall
==>
begin
  reset_state();
end;

-- starting in SYNC stands for the EN write that would take one from the budget
ruleset start_in_sync: boolean do
  startstate
  begin
    reset_state();
    if start_in_sync then
      state_q := SYNC;
    endif;
  end;
endruleset;

-- invariants

function failed_in_flight(i: id_t): count_t;
var
  count: count_t;
begin
  count := 0;
  for n: write_t do
    if link_burst_pending(i, n) then
      if slot[i][n].link = LINK_FAILED then
        count := count + 1;
      endif;
    endif;
  endfor;
  return count;
end;

function bursts_in_flight(i: id_t): count_t;
var
  count: count_t;
begin
  count := 0;
  for n: write_t do
    if link_burst_pending(i, n) then
      count := count + 1;
    endif;
  endfor;
  return count;
end;

function quiet(): boolean;
begin
  for i: id_t do
    for n: write_t do
      if n < exited[i] then
        if !slot[i][n].fabric_in | link_burst_pending(i, n) then
          return false;
        endif;
      endif;
    endfor;
  endfor;
  return true;
end;

invariant "owed never above link bursts in flight"
  forall i: id_t do
    owed[i] <= bursts_in_flight(i)
  endforall;

invariant "owed equals the failed bursts still in flight"
  forall i: id_t do
    owed[i] = failed_in_flight(i)
  endforall;

invariant "failed bursts are the oldest in flight"
  forall i: id_t do
    forall n: write_t do
      !link_burst_pending(i, n) | n = 0 | !link_burst_pending(i, n - 1)
      | slot[i][n].link != LINK_FAILED | slot[i][n - 1].link = LINK_FAILED
    endforall
  endforall;

invariant "nothing owed in SYNC"
  state_q != SYNC | forall i: id_t do owed[i] = 0 endforall;

invariant "copies equal after a mirrored write with both copies okay"
  !quiet() | last_exit = 0
  | slot[id_of(last_exit)][write_of(last_exit)].treatment != MIRRORED
  | !slot[id_of(last_exit)][write_of(last_exit)].partner_okay
  | (local_image = last_exit & partner_image = last_exit);
