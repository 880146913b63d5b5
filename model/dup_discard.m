const
  SEQ_N: 32;         -- sequence space, wraps
  WINDOW: 4;         -- bitmap length
  FRAMES: 3;         -- frames sent by the source
  START_SEQ: 30;     -- first sequence, so the run crosses the wrap
  GAP: 4;            -- jump over frames lost on both paths, wide enough to clear the bitmap

type
  seq_t: 0..SEQ_N-1;
  pos_t: 0..WINDOW-1;
  frame_t: 0..FRAMES-1;
  next_t: 0..FRAMES;
  port_t: 0..1;
  class_t: enum { IN_WINDOW, AHEAD, BEHIND };
  copy_t: enum { GOOD, BAD, LOST, REFUSED };  -- refused by the output queue at admission

  record_t: record
    active: boolean;
    frame: frame_t;     -- for the checks only
    seq: seq_t;
    good: boolean;      -- good end and admitted, fixed when the copy arrives
    took: boolean;      -- direction taken, one standing for all since each has its own bits
    class: class_t;
    twin: boolean;      -- a twin on the other port relied on this record
    relied_by: array [frame_t] of boolean; -- for the checks only
  end;

var
  frame_seq: array [frame_t] of seq_t;
  next_frame: array [port_t] of next_t;
  rec: array [port_t] of record_t;

  valid: boolean;
  base: seq_t;
  bits: array [pos_t] of boolean;

  intact: array [frame_t] of 0..2;
  arrived_good: array [frame_t] of boolean;
  lost: array [frame_t] of boolean;
  twin_losses: 0..FRAMES * 2;

-- HELPERS

function distance(q: seq_t): seq_t;
begin
  return (q + SEQ_N - base) % SEQ_N;
end;

function classify(q: seq_t): class_t;
begin
  if !valid then return AHEAD; end;
  if distance(q) < WINDOW then return IN_WINDOW; end;
  if distance(q) < SEQ_N / 2 then return AHEAD; end;
  return BEHIND;
end;

-- Sets the bit of q as a header test would now: in the window it is set, ahead of the window
-- the window slides so that q becomes its top bit, behind the window nothing changes.
procedure apply_seq(q: seq_t);
var shift: 0..SEQ_N;
begin
  if !valid then
    valid := true;
    base := (q + SEQ_N - (WINDOW - 1)) % SEQ_N;
    for i: pos_t do bits[i] := (i = WINDOW - 1); end;
  elsif distance(q) < WINDOW then
    bits[distance(q)] := true;
  elsif distance(q) < SEQ_N / 2 then
    shift := distance(q) - (WINDOW - 1);
    for i: pos_t do
      if i + shift < WINDOW then bits[i] := bits[i + shift]; else bits[i] := false; end;
    end;
    base := (base + shift) % SEQ_N;
    bits[WINDOW - 1] := true;
  end;
end;

procedure undefine_record(p: port_t);
begin
  undefine rec[p];
  rec[p].active := false;
end;

-- START

ruleset gap1: boolean; gap2: boolean do
startstate "source"
  frame_seq[0] := START_SEQ;
  frame_seq[1] := (START_SEQ + (gap1 ? GAP : 1)) % SEQ_N;
  frame_seq[2] := (frame_seq[1] + (gap2 ? GAP : 1)) % SEQ_N;
  for p: port_t do
    next_frame[p] := 0;
    undefine_record(p);
  end;
  valid := false;
  undefine base;
  undefine bits;
  for k: frame_t do
    intact[k] := 0;
    arrived_good[k] := false;
    lost[k] := false;
  end;
  twin_losses := 0;
end;
end;

-- Path skew stays below the window: a port starts a frame only after the other port has started
-- every frame a window or more older. A later copy is behind by rule.
function skew_ok(p: port_t; k: frame_t): boolean;
begin
  for j: frame_t do
    if j < k & (frame_seq[k] + SEQ_N - frame_seq[j]) % SEQ_N >= WINDOW & next_frame[1 - p] <= j then
      return false;
    end;
  end;
  return true;
end;

-- HEADER DECISION
-- A bad copy may carry any sequence number, because the header itself may be corrupted.

ruleset p: port_t; copy: copy_t; q: seq_t do
rule "header"
  !rec[p].active & next_frame[p] < FRAMES & skew_ok(p, next_frame[p]) &
  (copy = BAD | q = frame_seq[next_frame[p]])
==>
var k: frame_t; other: port_t; dup: boolean; class: class_t;
begin
  k := next_frame[p];
  next_frame[p] := next_frame[p] + 1;
  if copy != LOST then
    other := 1 - p;
    class := classify(q);
    dup := class = BEHIND | (class = IN_WINDOW & bits[distance(q)]);
    if rec[other].active & rec[other].seq = q & rec[other].took then
      dup := true;
      rec[other].twin := true;
      rec[other].relied_by[k] := true;
    end;
    if !dup & class = IN_WINDOW then
      bits[distance(q)] := true;
    end;
    rec[p].active := true;
    rec[p].frame := k;
    rec[p].seq := q;
    rec[p].good := copy = GOOD;
    rec[p].took := !dup;
    rec[p].class := class;
    rec[p].twin := false;
    for j: frame_t do rec[p].relied_by[j] := false; end;
    if copy = GOOD then arrived_good[k] := true; end;
  end;
end;
end;

-- END OF FRAME
-- A good end commits the record. A bad end, or a direction the output refused, clears the bits
-- that are still in the window.

ruleset p: port_t do
rule "end"
  rec[p].active
==>
begin
  if rec[p].good then
    if rec[p].took then
      assert intact[rec[p].frame] < 2 "intact count overflow";
      intact[rec[p].frame] := intact[rec[p].frame] + 1;
      if rec[p].class != IN_WINDOW then
        apply_seq(rec[p].seq);
      end;
    end;
  else
    if rec[p].took & rec[p].class = IN_WINDOW & valid then
      if distance(rec[p].seq) < WINDOW then
        bits[distance(rec[p].seq)] := false;
      end;
    end;
    if rec[p].twin then
      twin_losses := twin_losses + 1;
      for j: frame_t do
        if rec[p].relied_by[j] then lost[j] := true; end;
      end;
    end;
  end;
  undefine_record(p);
end;
end;

rule "quiet"
  next_frame[0] = FRAMES & next_frame[1] = FRAMES & !rec[0].active & !rec[1].active
==>
begin
end;

-- PROPERTIES

invariant "delivered at most once"
  forall k: frame_t do intact[k] <= 1 end;

invariant "delivered at least once unless a twin loss is counted"
  (next_frame[0] = FRAMES & next_frame[1] = FRAMES & !rec[0].active & !rec[1].active) ->
  forall k: frame_t do arrived_good[k] -> (intact[k] = 1 | lost[k]) end;

function missing(): 0..FRAMES;
var count: 0..FRAMES;
begin
  count := 0;
  for k: frame_t do
    if arrived_good[k] & intact[k] = 0 then count := count + 1; end;
  end;
  return count;
end;

invariant "every frame lost is counted"
  (next_frame[0] = FRAMES & next_frame[1] = FRAMES & !rec[0].active & !rec[1].active) ->
  missing() <= twin_losses;
