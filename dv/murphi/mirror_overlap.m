-- mirroring engine overlap check, cycle by cycle

const
  IDS: 2;
  BLOCKS: 2;
  ENTRIES: 3;
  RING_DEPTH: 2;
  WRITES: 4;

type
  id_t: 0..IDS-1;
  block_t: 0..BLOCKS-1;
  entry_t: 0..ENTRIES-1;
  slot_t: 0..RING_DEPTH-1;
  ring_count_t: 0..RING_DEPTH;
  aw_choice_t: 0..IDS*BLOCKS*2;
  free_choice_t: 0..IDS;

  state_t: enum { OFF, SYNC, BROKEN };
  treatment_t: enum { PLAIN, MIRRORED, UNMIRRORED_BROKEN };
  event_t: enum { EV_NONE, EV_BREAK, EV_EN_CLEAR, EV_ENTER_SYNC };

  match_t: array [entry_t] of boolean;

  stage1_t: record
    valid: boolean;
    id: id_t;
    block: block_t;
    persistent: boolean;
  end;

  stage2_t: record
    valid: boolean;
    id: id_t;
    block: block_t;
    persistent: boolean;
    match: match_t;
  end;

  entry_rec_t: record
    valid: boolean;
    id: id_t;
    block: block_t;
  end;

  -- completion slot, also the record of what is outstanding to the bridge
  slot_rec_t: record
    persistent: boolean;
    block: block_t;
    entry: entry_t;
    treatment: treatment_t;
  end;

var
  budget: 0..WRITES;
  state_q: state_t;

  -- pipeline
  stage1: stage1_t;
  stage2: stage2_t;

  -- overlap table
  hazard_table: array [entry_t] of entry_rec_t;

  -- completion rings, oldest first
  ring: array [id_t] of array [slot_t] of slot_rec_t;
  ring_len: array [id_t] of ring_count_t;

-- helpers

function aw_id(a: aw_choice_t): id_t;
begin
  return (a - 1) % IDS;
end;

function aw_block(a: aw_choice_t): block_t;
begin
  return ((a - 1) / IDS) % BLOCKS;
end;

function aw_persistent(a: aw_choice_t): boolean;
begin
  return (a - 1) / (IDS * BLOCKS) = 1;
end;

function free_entry_exists(): boolean;
begin
  for i: entry_t do
    if !hazard_table[i].valid then
      return true;
    endif;
  endfor;
  return false;
end;

function free_entry(): entry_t;
begin
  for i: entry_t do
    if !hazard_table[i].valid then
      return i;
    endif;
  endfor;
  error "no free entry";
end;

-- effective state of the cycle, after any break of the cycle
function cycle_state(event: event_t): state_t;
begin
  if event = EV_BREAK then
    return BROKEN;
  endif;
  return state_q;
end;

function live_match(): boolean;
begin
  for i: entry_t do
    if stage2.match[i] & hazard_table[i].valid then
      return true;
    endif;
  endfor;
  return false;
end;

function stage2_holds(event: event_t): boolean;
begin
  return stage2.valid & stage2.persistent & cycle_state(event) = SYNC & live_match();
end;

function stage2_leaves(fork_ready: boolean; event: event_t): boolean;
begin
  return stage2.valid & !stage2_holds(event) & ring_len[stage2.id] < RING_DEPTH
         & (!stage2.persistent | free_entry_exists()) & fork_ready;
end;

function stage1_advances(fork_ready: boolean; event: event_t): boolean;
begin
  return stage1.valid & (!stage2.valid | stage2_leaves(fork_ready, event));
end;

-- a persistent write of another id to the block is outstanding to the bridge
function true_overlap(id: id_t; block: block_t): boolean;
begin
  for k: id_t do
    if k != id then
      for s: slot_t do
        if s < ring_len[k] then
          if ring[k][s].persistent & ring[k][s].block = block then
            return true;
          endif;
        endif;
      endfor;
    endif;
  endfor;
  return false;
end;

procedure ring_pop(k: id_t);
begin
  for s: slot_t do
    if s + 1 < ring_len[k] then
      ring[k][s] := ring[k][s + 1];
    endif;
  endfor;
  ring_len[k] := ring_len[k] - 1;
  undefine ring[k][ring_len[k]];
end;

procedure reset_state();
begin
  budget := WRITES;
  state_q := OFF;
  undefine stage1;
  stage1.valid := false;
  undefine stage2;
  stage2.valid := false;
  for i: entry_t do
    undefine hazard_table[i];
    hazard_table[i].valid := false;
  endfor;
  for k: id_t do
    undefine ring[k];
    ring_len[k] := 0;
  endfor;
end;

function event_allowed(event: event_t): boolean;
begin
  switch event
  case EV_NONE:
    return true;
  case EV_BREAK:
    return state_q = SYNC;
  case EV_EN_CLEAR:
    return state_q != OFF;
  case EV_ENTER_SYNC:
    return state_q != SYNC;
  endswitch;
end;

-- clock

-- The whole cycle is one rule. Its parameters are the inputs of the cycle: an
-- AW taken from the bridge, fork room, a state event and one B to the bridge.
-- Firmware may enter SYNC in any cycle, because the refusal rules only remove
-- cycles in which it could.
ruleset aw: aw_choice_t; fork_ready: boolean; event: event_t; free: free_choice_t do
  rule "clock"
    event_allowed(event)
    & (aw = 0 | (budget > 0 & (!stage1.valid | stage1_advances(fork_ready, event))))
    & (free = IDS | ring_len[free] > 0)
    & (fork_ready | stage2.valid)
  ==>
  var
    leaves: boolean;
    advances: boolean;
    alloc: entry_t;
    treatment: treatment_t;
    next_match: match_t;
    k: id_t;
  begin
    -- stage 2 decision on this cycle's valid bits
    leaves := stage2_leaves(fork_ready, event);
    if stage2_holds(event) then
      assert true_overlap(stage2.id, stage2.block) "held with no true overlap";
    endif;
    if leaves & stage2.persistent then
      alloc := free_entry();
    endif;

    -- stage 1 compare, with the stage-2 aw forwarded
    advances := stage1_advances(fork_ready, event);
    if advances then
      for i: entry_t do
        next_match[i] := false;
        if hazard_table[i].valid then
          next_match[i] := hazard_table[i].id != stage1.id & hazard_table[i].block = stage1.block;
        endif;
      endfor;
      if leaves & stage2.persistent & stage2.id != stage1.id & stage2.block = stage1.block then
        next_match[alloc] := true;
      endif;
    endif;

    -- b to the bridge frees the entry from the next cycle
    if free != IDS then
      k := free;
      if ring[k][0].persistent then
        assert hazard_table[ring[k][0].entry].valid "freeing an invalid entry";
        undefine hazard_table[ring[k][0].entry];
        hazard_table[ring[k][0].entry].valid := false;
      endif;
      ring_pop(k);
    endif;

    -- stage 2 leaves with its treatment
    if leaves then
      k := stage2.id;
      if !stage2.persistent then
        treatment := PLAIN;
      else
        switch cycle_state(event)
        case SYNC:
          treatment := MIRRORED;
        case BROKEN:
          treatment := UNMIRRORED_BROKEN;
        case OFF:
          treatment := PLAIN;
        endswitch;
      endif;
      if treatment = MIRRORED then
        assert !true_overlap(k, stage2.block) "mirrored write issued over an outstanding write of another id";
      endif;
      ring[k][ring_len[k]].persistent := stage2.persistent;
      ring[k][ring_len[k]].block := stage2.block;
      ring[k][ring_len[k]].treatment := treatment;
      if stage2.persistent then
        assert !hazard_table[alloc].valid "entry allocated twice";
        hazard_table[alloc].valid := true;
        hazard_table[alloc].id := k;
        hazard_table[alloc].block := stage2.block;
        ring[k][ring_len[k]].entry := alloc;
      endif;
      ring_len[k] := ring_len[k] + 1;
      undefine stage2;
      stage2.valid := false;
    endif;

    -- stage 1 moves on, the bridge aw enters stage 1
    if advances then
      stage2.valid := true;
      stage2.id := stage1.id;
      stage2.block := stage1.block;
      stage2.persistent := stage1.persistent;
      stage2.match := next_match;
      undefine stage1;
      stage1.valid := false;
    endif;
    if aw != 0 then
      stage1.valid := true;
      stage1.id := aw_id(aw);
      stage1.block := aw_block(aw);
      stage1.persistent := aw_persistent(aw);
      budget := budget - 1;
    endif;

    -- state register
    switch event
    case EV_NONE:
    case EV_BREAK:
      state_q := BROKEN;
    case EV_EN_CLEAR:
      state_q := OFF;
    case EV_ENTER_SYNC:
      state_q := SYNC;
    endswitch;
  end;
endruleset;

rule "all answered"
  budget = 0 & !stage1.valid & !stage2.valid
  & forall k: id_t do ring_len[k] = 0 endforall
==>
begin
  for i: entry_t do
    assert !hazard_table[i].valid "entry left valid";
  endfor;
  reset_state();
end;

startstate
begin
  reset_state();
end;

-- invariants

function entry_users(i: entry_t): 0..IDS*RING_DEPTH;
var
  count: 0..IDS*RING_DEPTH;
begin
  count := 0;
  for k: id_t do
    for s: slot_t do
      if s < ring_len[k] then
        if ring[k][s].persistent then
          if ring[k][s].entry = i then
            count := count + 1;
          endif;
        endif;
      endif;
    endfor;
  endfor;
  return count;
end;

invariant "entry valid exactly while its write is outstanding"
  forall i: entry_t do
    (hazard_table[i].valid ? entry_users(i) = 1 : entry_users(i) = 0)
  endforall;

invariant "entry holds its write's id and block"
  forall k: id_t do
    forall s: slot_t do
      s >= ring_len[k] | !ring[k][s].persistent
      | (hazard_table[ring[k][s].entry].id = k
         & hazard_table[ring[k][s].entry].block = ring[k][s].block)
    endforall
  endforall;

liveness "pipeline drains"
  !stage1.valid & !stage2.valid;
