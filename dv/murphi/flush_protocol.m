const
  WRITES: 2;
  FLUSHES: 3;
  CLEARS: 1;
  LINK_DOWNS: 1;
  EPOCHS: 4;
  STREAM_DEPTH: 2;

type
  epoch_t: 0..EPOCHS-1;
  pending_t: 0..EPOCHS;
  write_count_t: 0..WRITES;
  write_id_t: 1..WRITES;
  flush_count_t: 0..FLUSHES;
  flush_id_t: 1..FLUSHES;
  clear_count_t: 0..CLEARS;
  stream_count_t: 0..STREAM_DEPTH;

  op_kind_t: enum { OP_WRITE, OP_FLUSH, OP_SYNC, OP_CLEAR };
  fate_t: enum { IN_FLIGHT, DURABLE, LOST };

  stream_op_t: record
    kind: op_kind_t;
    write_id: write_id_t;
    flush_id: flush_id_t;
    stale: boolean;
    mark_err: boolean;
  end;

  tracker_t: record
    write_id: write_id_t;
    persistent: boolean;
    epoch: epoch_t;
    w_done: boolean;
    issued: boolean;
    drop: boolean;
  end;

  ring_entry_t: record
    valid: boolean;
    kind: op_kind_t;
    seq: flush_id_t;
    stale: boolean;
  end;

  message_t: record
    seq: flush_id_t;
    err: boolean;
  end;

  -- what the host issued, kept to judge every answer
  host_write_t: record
    persistent: boolean;
    flushes_before: flush_count_t;
    clears_before: clear_count_t;
    fate: fate_t;
    clears_at_loss: clear_count_t;
  end;

  host_flush_t: record
    kind: op_kind_t;
    clears_before: clear_count_t;
    stale: boolean;
    done: boolean;
    err: boolean;
    told: boolean;
  end;

var
  -- host and its view
  link_downs: 0..LINK_DOWNS;
  writes_issued: write_count_t;
  flushes_issued: flush_count_t;
  clears_issued: clear_count_t;
  host_writes: array [write_id_t] of host_write_t;
  host_flushes: array [flush_id_t] of host_flush_t;

  -- ordered stream into the ordering point
  stream: array [0..STREAM_DEPTH-1] of stream_op_t;
  stream_count: stream_count_t;

  -- write trackers of the host, oldest first
  trackers: array [0..WRITES-1] of tracker_t;
  tracker_count: write_count_t;

  -- epochs and flush ring
  epoch_count: array [epoch_t] of write_count_t;
  epoch_err: array [epoch_t] of boolean;
  current_epoch: epoch_t;
  ring: array [epoch_t] of ring_entry_t;
  ring_head: epoch_t;
  ring_pending: pending_t;
  seq_last: flush_count_t;

  -- group error and its deferred clear
  grp_err: boolean;
  clear_pending: boolean;
  clear_seq: 1..FLUSHES+1;
  err_after_clear: boolean;

  -- coalescing and the record request
  coalesce_at_start: boolean;
  coalesce: boolean;
  batch_open: boolean;
  batch: message_t;
  record_valid: boolean;
  pending_record: message_t;

  -- messages to the host
  record_chan: array [0..FLUSHES-1] of message_t;
  record_chan_count: flush_count_t;
  response_chan: array [0..FLUSHES-1] of message_t;
  response_chan_count: flush_count_t;

-- helpers

procedure stream_push(kind: op_kind_t; write_id: write_id_t; flush_id: flush_id_t);
begin
  stream[stream_count].kind := kind;
  stream[stream_count].stale := false;
  if kind = OP_WRITE then
    stream[stream_count].write_id := write_id;
  elsif kind = OP_FLUSH | kind = OP_SYNC then
    stream[stream_count].flush_id := flush_id;
  else
    stream[stream_count].mark_err := false;
  endif;
  stream_count := stream_count + 1;
end;

procedure stream_pop();
begin
  for i: 0..STREAM_DEPTH-2 do
    stream[i] := stream[i+1];
  endfor;
  undefine stream[STREAM_DEPTH-1];
  stream_count := stream_count - 1;
end;

procedure tracker_pop();
begin
  for i: 0..WRITES-2 do
    trackers[i] := trackers[i+1];
  endfor;
  undefine trackers[WRITES-1];
  tracker_count := tracker_count - 1;
end;

procedure record_chan_pop();
begin
  for i: 0..FLUSHES-2 do
    record_chan[i] := record_chan[i+1];
  endfor;
  undefine record_chan[FLUSHES-1];
  record_chan_count := record_chan_count - 1;
end;

procedure response_chan_pop();
begin
  for i: 0..FLUSHES-2 do
    response_chan[i] := response_chan[i+1];
  endfor;
  undefine response_chan[FLUSHES-1];
  response_chan_count := response_chan_count - 1;
end;

procedure apply_clear();
begin
  grp_err := err_after_clear;
  clear_pending := false;
  err_after_clear := false;
  undefine clear_seq;
end;

procedure close_batch();
begin
  record_valid := true;
  pending_record := batch;
  batch_open := false;
  undefine batch;
end;

-- a success for flush k needs every earlier persistent write durable that
-- follows the last clear before k, lies in the epoch that k closes, or was
-- lost after the host issued that clear
function success_allowed(k: flush_id_t): boolean;
begin
  for w: write_id_t do
    if w <= writes_issued then
      if host_writes[w].persistent
         & host_writes[w].flushes_before < k
         & host_writes[w].fate != DURABLE
         & (host_writes[w].clears_before = host_flushes[k].clears_before
            | host_writes[w].flushes_before = k - 1
            | (host_writes[w].fate = LOST
               & host_writes[w].clears_at_loss >= host_flushes[k].clears_before)) then
        return false;
      endif;
    endif;
  endfor;
  return true;
end;

function head_status_err(): boolean;
begin
  if clear_pending & clear_seq = ring[ring_head].seq then
    return epoch_err[ring_head] | err_after_clear;
  endif;
  return epoch_err[ring_head] | grp_err;
end;

procedure retire_error(epoch: epoch_t);
begin
  epoch_err[epoch] := true;
  grp_err := true;
  if clear_pending then
    err_after_clear := true;
  endif;

  -- marked clears still in the stream
  for i: 0..STREAM_DEPTH-1 do
    if i < stream_count then
      if stream[i].kind = OP_CLEAR & !stream[i].stale then
        stream[i].mark_err := true;
      endif;
    endif;
  endfor;
end;

procedure initialize(coalescing: boolean);
begin
  link_downs := 0;
  writes_issued := 0;
  flushes_issued := 0;
  clears_issued := 0;
  undefine host_writes;
  undefine host_flushes;
  undefine stream;
  stream_count := 0;
  undefine trackers;
  tracker_count := 0;
  for e: epoch_t do
    epoch_count[e] := 0;
    epoch_err[e] := false;
    undefine ring[e];
    ring[e].valid := false;
  endfor;
  current_epoch := 0;
  ring_head := 0;
  ring_pending := 0;
  seq_last := 0;
  grp_err := false;
  clear_pending := false;
  undefine clear_seq;
  err_after_clear := false;
  coalesce_at_start := coalescing;
  coalesce := coalescing;
  batch_open := false;
  undefine batch;
  record_valid := false;
  undefine pending_record;
  undefine record_chan;
  record_chan_count := 0;
  undefine response_chan;
  response_chan_count := 0;
end;

-- host

ruleset persistent: boolean do
  rule "host write"
    writes_issued < WRITES & stream_count < STREAM_DEPTH
  ==>
  begin
    writes_issued := writes_issued + 1;
    host_writes[writes_issued].persistent := persistent;
    host_writes[writes_issued].flushes_before := flushes_issued;
    host_writes[writes_issued].clears_before := clears_issued;
    host_writes[writes_issued].fate := IN_FLIGHT;
    stream_push(OP_WRITE, writes_issued, 1);
  end;
endruleset;

ruleset kind: op_kind_t do
  rule "host flush"
    (kind = OP_FLUSH | kind = OP_SYNC)
    & flushes_issued < FLUSHES & stream_count < STREAM_DEPTH
  ==>
  begin
    flushes_issued := flushes_issued + 1;
    host_flushes[flushes_issued].kind := kind;
    host_flushes[flushes_issued].clears_before := clears_issued;
    host_flushes[flushes_issued].stale := false;
    host_flushes[flushes_issued].done := false;
    host_flushes[flushes_issued].told := false;
    stream_push(kind, 1, flushes_issued);
  end;
endruleset;

-- issue into the stream stands for the clear's w beat, where it is marked
rule "host clears grp_err"
  clears_issued < CLEARS & stream_count < STREAM_DEPTH
==>
begin
  clears_issued := clears_issued + 1;
  stream_push(OP_CLEAR, 1, 1);
end;

-- the link comes back in the same step, as nothing can enter while it is down
rule "link down and up"
  link_downs < LINK_DOWNS
==>
begin
  link_downs := link_downs + 1;

  for i: 0..STREAM_DEPTH-1 do
    if i < stream_count then
      stream[i].stale := true;
      if stream[i].kind = OP_CLEAR then
        undefine stream[i].mark_err;
      endif;
    endif;
  endfor;
  for i: 0..WRITES-1 do
    if i < tracker_count then
      if !trackers[i].w_done then
        trackers[i].drop := true;
      endif;
    endif;
  endfor;
  for e: epoch_t do
    if ring[e].valid then
      ring[e].stale := true;
    endif;
  endfor;

  batch_open := false;
  undefine batch;
  record_valid := false;
  undefine pending_record;
  undefine record_chan;
  record_chan_count := 0;
  undefine response_chan;
  response_chan_count := 0;
  coalesce := false;

  for k: flush_id_t do
    if k <= flushes_issued then
      if !host_flushes[k].told then
        host_flushes[k].stale := true;
      endif;
    endif;
  endfor;
end;

-- ordering point

rule "ordering point takes write"
  stream_count > 0 & stream[0].kind = OP_WRITE & ring_pending < EPOCHS
==>
var
  id: write_id_t;
begin
  id := stream[0].write_id;
  trackers[tracker_count].write_id := id;
  trackers[tracker_count].persistent := host_writes[id].persistent;
  trackers[tracker_count].epoch := current_epoch;
  trackers[tracker_count].w_done := false;
  trackers[tracker_count].issued := false;
  trackers[tracker_count].drop := stream[0].stale;
  tracker_count := tracker_count + 1;
  if host_writes[id].persistent then
    epoch_count[current_epoch] := epoch_count[current_epoch] + 1;
  endif;
  stream_pop();
end;

rule "ordering point takes flush"
  stream_count > 0 & (stream[0].kind = OP_FLUSH | stream[0].kind = OP_SYNC)
  & ring_pending < EPOCHS
==>
begin
  seq_last := seq_last + 1;
  assert seq_last = stream[0].flush_id "sequence differs from issue order";
  assert !ring[current_epoch].valid "ring slot of the open epoch in use";
  ring[current_epoch].valid := true;
  ring[current_epoch].kind := stream[0].kind;
  ring[current_epoch].seq := seq_last;
  ring[current_epoch].stale := stream[0].stale;
  ring_pending := ring_pending + 1;
  current_epoch := (current_epoch + 1) % EPOCHS;
  if ring_pending < EPOCHS then
    assert epoch_count[current_epoch] = 0 & !epoch_err[current_epoch]
      "epoch reopened before it was freed";
  endif;
  stream_pop();
end;

rule "ordering point takes grp_err clear"
  stream_count > 0 & stream[0].kind = OP_CLEAR
==>
begin
  if !stream[0].stale then
    if ring_pending = 0 then
      grp_err := stream[0].mark_err;
    elsif !clear_pending then
      clear_pending := true;
      clear_seq := seq_last + 1;
      err_after_clear := stream[0].mark_err;
    elsif clear_seq = seq_last + 1 then
      err_after_clear := stream[0].mark_err;
    endif;
  endif;
  stream_pop();
end;

-- write data, memory and retire

rule "last w beat accepted"
  exists i: 0..WRITES-1 do
      i < tracker_count & !trackers[i].w_done & !trackers[i].drop
    endexists
==>
var
  found: boolean;
begin
  found := false;
  for i: 0..WRITES-1 do
    if !found & i < tracker_count then
      if !trackers[i].w_done & !trackers[i].drop then
        trackers[i].w_done := true;
        found := true;
      endif;
    endif;
  endfor;
end;

function next_issue(): write_count_t;
begin
  for i: 0..WRITES-1 do
    if i < tracker_count then
      if !trackers[i].issued then
        return i;
      endif;
    endif;
  endfor;
  return WRITES;
end;

rule "scheduler issues write"
  next_issue() < WRITES
  & trackers[next_issue()].w_done & !trackers[next_issue()].drop
==>
begin
  trackers[next_issue()].issued := true;
end;

ruleset ok: boolean do
  rule "memory b"
    tracker_count > 0 & trackers[0].issued
  ==>
  var
    id: write_id_t;
  begin
    id := trackers[0].write_id;
    if trackers[0].persistent then
      epoch_count[trackers[0].epoch] := epoch_count[trackers[0].epoch] - 1;
      if ok then
        host_writes[id].fate := DURABLE;
      else
        host_writes[id].fate := LOST;
        host_writes[id].clears_at_loss := clears_issued;
        retire_error(trackers[0].epoch);
      endif;
    else
      host_writes[id].fate := LOST;
    endif;
    tracker_pop();
  end;
endruleset;

rule "scheduler retires dropped write"
  tracker_count > 0 & trackers[0].drop
==>
begin
  host_writes[trackers[0].write_id].fate := LOST;
  if trackers[0].persistent then
    host_writes[trackers[0].write_id].clears_at_loss := clears_issued;
    epoch_count[trackers[0].epoch] := epoch_count[trackers[0].epoch] - 1;
    retire_error(trackers[0].epoch);
  endif;
  tracker_pop();
end;

-- flush completion

rule "ring head completes"
  ring_pending > 0 & epoch_count[ring_head] = 0
  & !(ring[ring_head].kind = OP_FLUSH & !ring[ring_head].stale & batch_open
      & batch.err != head_status_err() & record_valid)
==>
var
  k: flush_id_t;
  err: boolean;
begin
  assert ring[ring_head].valid "ring head empty with flushes pending";
  k := ring[ring_head].seq;
  err := head_status_err();
  if clear_pending & clear_seq = k then
    apply_clear();
  endif;

  for j: flush_id_t do
    if j < k then
      assert host_flushes[j].done "flush completed out of order";
    endif;
  endfor;
  assert !host_flushes[k].done "flush completed twice";
  host_flushes[k].done := true;
  host_flushes[k].err := err;
  if !ring[ring_head].stale & !err then
    assert success_allowed(k) "success reported with a persistent write not durable";
  endif;

  if !ring[ring_head].stale then
    if ring[ring_head].kind = OP_SYNC then
      response_chan[response_chan_count].seq := k;
      response_chan[response_chan_count].err := err;
      response_chan_count := response_chan_count + 1;
    else
      if batch_open & batch.err != err then
        close_batch();
      endif;
      batch_open := true;
      batch.seq := k;
      batch.err := err;
      if !coalesce & !record_valid then
        close_batch();
      endif;
    endif;
  endif;

  epoch_err[ring_head] := false;
  undefine ring[ring_head];
  ring[ring_head].valid := false;
  ring_head := (ring_head + 1) % EPOCHS;
  ring_pending := ring_pending - 1;
  if ring_pending = 0 & clear_pending then
    apply_clear();
  endif;
end;

rule "coalescing timer expires"
  batch_open & !record_valid
==>
begin
  close_batch();
end;

rule "outbound grants record"
  record_valid & record_chan_count < FLUSHES
==>
begin
  record_chan[record_chan_count] := pending_record;
  record_chan_count := record_chan_count + 1;
  record_valid := false;
  undefine pending_record;
end;

-- host receives

rule "host receives record"
  record_chan_count > 0
==>
var
  s: flush_id_t;
  err: boolean;
begin
  s := record_chan[0].seq;
  err := record_chan[0].err;
  assert s <= flushes_issued "record for a flush never issued";
  assert host_flushes[s].kind = OP_FLUSH "record for a flush_sync";
  assert !host_flushes[s].stale "record for a flush of a link that went down";
  assert !host_flushes[s].told "record duplicated or out of order";
  assert host_flushes[s].done & host_flushes[s].err = err "record differs from completion";
  for j: flush_id_t do
    if j <= s & host_flushes[j].kind = OP_FLUSH & !host_flushes[j].stale
       & !host_flushes[j].told then
      assert host_flushes[j].done & host_flushes[j].err = err
        "record covers a flush of another status";
      host_flushes[j].told := true;
    endif;
  endfor;
  record_chan_pop();
end;

rule "host receives flush_sync data"
  response_chan_count > 0
==>
var
  s: flush_id_t;
begin
  s := response_chan[0].seq;
  assert s <= flushes_issued "response for a flush never issued";
  assert host_flushes[s].kind = OP_SYNC "response for a flush_req";
  assert !host_flushes[s].stale "response for a read of a link that went down";
  assert !host_flushes[s].told "response duplicated";
  assert host_flushes[s].done & host_flushes[s].err = response_chan[0].err
    "response differs from completion";
  for j: flush_id_t do
    if j < s & host_flushes[j].kind = OP_SYNC & !host_flushes[j].stale then
      assert host_flushes[j].told "responses out of order";
    endif;
  endfor;
  host_flushes[s].told := true;
  response_chan_pop();
end;

-- start again once everything is answered, so the end is no deadlock
rule "all answered"
  writes_issued = WRITES & flushes_issued = FLUSHES & clears_issued = CLEARS
  & stream_count = 0 & tracker_count = 0 & ring_pending = 0
  & !batch_open & !record_valid & record_chan_count = 0 & response_chan_count = 0
==>
begin
  for k: flush_id_t do
    assert host_flushes[k].stale | host_flushes[k].told "flush never answered";
  endfor;
  for e: epoch_t do
    assert epoch_count[e] = 0 "epoch left busy";
    assert e = current_epoch | !epoch_err[e] "error bit of a freed epoch left set";
  endfor;
  assert !clear_pending "clear never applied";
  initialize(coalesce_at_start);
end;

ruleset coalescing: boolean do
  startstate
  begin
    initialize(coalescing);
  end;
endruleset;
