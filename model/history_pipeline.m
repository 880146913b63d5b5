const
  KEYS: 3;
  WAYS: 2;
  ROWS: 2;
  SEQS: 2;           -- bitmap length
  MAX_OPS: 5;        -- ops issued before the pipeline drains
  BYPASS_OPS: 2;     -- older ops whose results an op takes over its own read data

  -- Ages in slots of two cycles. An op issued at cycle c reads the ways at c + 1, modifies at
  -- c + 4 and writes at c + 6, so reads and writes never share a cycle.
  MODIFY_AGE: 1;
  WRITE_AGE: 2;
  DONE_AGE: MODIFY_AGE + BYPASS_OPS;

type
  key_t: 0..KEYS-1;
  way_t: 0..WAYS-1;
  row_t: 0..ROWS-1;
  seq_t: 0..SEQS-1;
  age_t: 0..DONE_AGE;
  count_t: 0..MAX_OPS;
  kind_t: enum { TEST, UNSET, RELOCATE, SWEEP };
  place_t: enum { IN_WAY, IN_STASH };

  entry_t: record
    valid: boolean;
    key: key_t;
    bits: array [seq_t] of boolean;
    fresh: boolean;  -- updated since the last sweep visit
  end;

  view_t: array [way_t] of entry_t;

  write_t: record
    valid: boolean;
    place: place_t;
    way: way_t;
    row: row_t;
    entry: entry_t;
  end;

  op_t: record
    valid: boolean;
    kind: kind_t;
    key: key_t;
    seq: seq_t;
    way: way_t;      -- sweep slot
    row: row_t;
    read: view_t;    -- way data read at issue + 1
    writes: array [0..1] of write_t;
  end;

var
  ram: array [way_t] of array [row_t] of entry_t;
  stash: entry_t;
  ops: array [age_t] of op_t;  -- indexed by age in slots
  issued: count_t;

  ref_ram: array [way_t] of array [row_t] of entry_t;
  ref_stash: entry_t;

-- HASHES
-- Each way has its own hash, so keys 0 and 2 meet in way 0 and keys 0 and 1 in way 1.

function row_of(key: key_t; way: way_t): row_t;
begin
  if way = 0 then return key % ROWS; end;
  return (key / ROWS) % ROWS;
end;

function same_entry(a: entry_t; b: entry_t): boolean;
begin
  if a.valid != b.valid then return false; end;
  if !a.valid then return true; end;
  if a.key != b.key | a.fresh != b.fresh then return false; end;
  for s: seq_t do
    if a.bits[s] != b.bits[s] then return false; end;
  end;
  return true;
end;

procedure clear_entry(var e: entry_t);
begin
  undefine e;
  e.valid := false;
end;

procedure clear_op(var op: op_t);
begin
  undefine op;
  op.valid := false;
end;

-- ALLOCATION
-- The new entry takes a free candidate slot, else candidate way pick, whose entry moves to the
-- stash and overwrites any stash entry there (counted as a stash overflow).

procedure decide(var op: op_t; var view_ways: view_t; var view_stash: entry_t; pick: way_t);
var found: boolean; free: boolean; target: way_t; moved: entry_t;
begin
  op.writes[0].valid := false;
  op.writes[1].valid := false;
  undefine op.writes[0].entry;
  undefine op.writes[1].entry;

  if op.kind = TEST then
    found := false;
    for w: way_t do
      if !found & view_ways[w].valid & view_ways[w].key = op.key then
        found := true;
        view_ways[w].bits[op.seq] := true;
        view_ways[w].fresh := true;
        op.writes[0].valid := true;
        op.writes[0].place := IN_WAY;
        op.writes[0].way := w;
        op.writes[0].row := row_of(op.key, w);
        op.writes[0].entry := view_ways[w];
      end;
    end;
    if !found & view_stash.valid & view_stash.key = op.key then
      found := true;
      view_stash.bits[op.seq] := true;
      view_stash.fresh := true;
      op.writes[0].valid := true;
      op.writes[0].place := IN_STASH;
      op.writes[0].entry := view_stash;
    end;
    if !found then
      free := false;
      for w: way_t do
        if !free & !view_ways[w].valid then free := true; target := w; end;
      end;
      if !free then
        target := pick;
        moved := view_ways[pick];
        view_stash := moved;
        op.writes[1].valid := true;
        op.writes[1].place := IN_STASH;
        op.writes[1].entry := moved;
      end;
      clear_entry(view_ways[target]);
      view_ways[target].valid := true;
      view_ways[target].key := op.key;
      for s: seq_t do view_ways[target].bits[s] := (s = op.seq); end;
      view_ways[target].fresh := true;
      op.writes[0].valid := true;
      op.writes[0].place := IN_WAY;
      op.writes[0].way := target;
      op.writes[0].row := row_of(op.key, target);
      op.writes[0].entry := view_ways[target];
    end;

  elsif op.kind = UNSET then
    -- A bad end clears its bit where the entry still exists and allocates nothing.
    for w: way_t do
      if view_ways[w].valid & view_ways[w].key = op.key then
        view_ways[w].bits[op.seq] := false;
        op.writes[0].valid := true;
        op.writes[0].place := IN_WAY;
        op.writes[0].way := w;
        op.writes[0].row := row_of(op.key, w);
        op.writes[0].entry := view_ways[w];
      end;
    end;
    if view_stash.valid & view_stash.key = op.key then
      view_stash.bits[op.seq] := false;
      op.writes[1].valid := true;
      op.writes[1].place := IN_STASH;
      op.writes[1].entry := view_stash;
    end;

  elsif op.kind = RELOCATE then
    -- One cuckoo step: the stash entry takes a free candidate slot, or way pick's place,
    -- whose entry goes to the stash in its turn. The key is any key, and the op does nothing
    -- unless that key is in the stash when it modifies.
    if view_stash.valid & view_stash.key = op.key then
      free := false;
      for w: way_t do
        if !free & !view_ways[w].valid then free := true; target := w; end;
      end;
      if !free then target := pick; end;
      moved := view_ways[target];
      view_ways[target] := view_stash;
      view_stash := moved;
      if !moved.valid then clear_entry(view_stash); end;
      op.writes[0].valid := true;
      op.writes[0].place := IN_WAY;
      op.writes[0].way := target;
      op.writes[0].row := row_of(op.key, target);
      op.writes[0].entry := view_ways[target];
      op.writes[1].valid := true;
      op.writes[1].place := IN_STASH;
      op.writes[1].entry := view_stash;
      end;

  else
    -- The sweep ages a live entry on its first visit and removes it on the next.
    if view_ways[op.way].valid then
      if view_ways[op.way].fresh then
        view_ways[op.way].fresh := false;
      else
        clear_entry(view_ways[op.way]);
      end;
      op.writes[0].valid := true;
      op.writes[0].place := IN_WAY;
      op.writes[0].way := op.way;
      op.writes[0].row := op.row;
      op.writes[0].entry := view_ways[op.way];
      end;
  end;
end;

-- Candidate slots of an op: its key's slot in each way, or for the sweep its one slot.
function slot_row(op: op_t; w: way_t): row_t;
begin
  if op.kind = SWEEP then return op.row; end;
  return row_of(op.key, w);
end;

function covers(op: op_t; w: way_t): boolean;
begin
  return op.kind != SWEEP | op.way = w;
end;

-- START

startstate "empty"
  for w: way_t do
    for r: row_t do
      clear_entry(ram[w][r]);
      clear_entry(ref_ram[w][r]);
    end;
  end;
  clear_entry(stash);
  clear_entry(ref_stash);
  for a: age_t do clear_op(ops[a]); end;
  issued := 0;
end;

-- ONE SLOT
-- Order inside a slot: the oldest op writes, the op at the modify stage decides from its read
-- data and the results of the older ops in flight, and a new op may issue and read.

ruleset kind: kind_t; key: key_t; seq: seq_t; sweep_way: way_t; sweep_row: row_t;
        pick: way_t; issue: boolean do
rule "slot"
  (issue -> issued < MAX_OPS) &
  (kind = TEST | kind = UNSET | seq = 0) &
  (kind = SWEEP | (sweep_way = 0 & sweep_row = 0)) &
  (kind != SWEEP | key = 0) &
  (issue | (kind = TEST & key = 0 & seq = 0 & sweep_way = 0 & sweep_row = 0)) &
  (ops[MODIFY_AGE].valid | pick = 0)
==>
var view_ways: view_t; view_stash: entry_t; op: op_t; older: age_t;
begin
  -- WRITE
  if ops[WRITE_AGE].valid then
    for i: 0..1 do
      if ops[WRITE_AGE].writes[i].valid then
        if ops[WRITE_AGE].writes[i].place = IN_WAY then
          ram[ops[WRITE_AGE].writes[i].way][ops[WRITE_AGE].writes[i].row] :=
            ops[WRITE_AGE].writes[i].entry;
        else
          stash := ops[WRITE_AGE].writes[i].entry;
        end;
      end;
    end;
  end;

  -- MODIFY
  -- The stash is in flops and read here. Older results are laid over the read data oldest
  -- first, so the newest wins.
  if ops[MODIFY_AGE].valid then
    op := ops[MODIFY_AGE];
    view_ways := op.read;
    view_stash := stash;
    for back: 1..BYPASS_OPS do
      older := MODIFY_AGE + BYPASS_OPS + 1 - back;
      if ops[older].valid then
        for i: 0..1 do
          if ops[older].writes[i].valid then
            if ops[older].writes[i].place = IN_STASH then
              view_stash := ops[older].writes[i].entry;
            else
              for w: way_t do
                if ops[older].writes[i].way = w & ops[older].writes[i].row = slot_row(op, w) then
                  view_ways[w] := ops[older].writes[i].entry;
                end;
              end;
            end;
          end;
        end;
      end;
    end;

    -- The view must be the state left by every older op, here the reference table.
    for w: way_t do
      if covers(op, w) then
        assert same_entry(view_ways[w], ref_ram[w][slot_row(op, w)]) "stale way data at modify";
      end;
    end;
    assert same_entry(view_stash, ref_stash) "stale stash data at modify";

    decide(op, view_ways, view_stash, pick);
    for w: way_t do
      if covers(op, w) then ref_ram[w][slot_row(op, w)] := view_ways[w]; end;
    end;
    ref_stash := view_stash;

    -- Only the results are kept past this stage.
    undefine op.kind;
    undefine op.key;
    undefine op.seq;
    undefine op.way;
    undefine op.row;
    undefine op.read;
    ops[MODIFY_AGE] := op;
  end;

  -- AGE
  for back: 0..DONE_AGE - 1 do
    ops[DONE_AGE - back] := ops[DONE_AGE - 1 - back];
  end;
  clear_op(ops[0]);

  -- ISSUE AND READ
  if issue then
    op.valid := true;
    op.kind := kind;
    op.key := key;
    op.seq := seq;
    op.way := sweep_way;
    op.row := sweep_row;
    for w: way_t do
      if covers(op, w) then op.read[w] := ram[w][slot_row(op, w)]; else undefine op.read[w]; end;
    end;
    for i: 0..1 do
      op.writes[i].valid := false;
      undefine op.writes[i].entry;
      undefine op.writes[i].place;
      undefine op.writes[i].way;
      undefine op.writes[i].row;
    end;
    if kind != TEST & kind != UNSET then undefine op.seq; end;
    if kind != SWEEP then undefine op.way; undefine op.row; end;
    ops[0] := op;
    issued := issued + 1;
  end;
end;
end;

-- PROPERTIES

function drained(): boolean;
begin
  for a: age_t do
    if ops[a].valid then return false; end;
  end;
  return true;
end;

invariant "tables match the ops applied in issue order"
  drained() ->
  (same_entry(stash, ref_stash) &
   forall w: way_t do forall r: row_t do same_entry(ram[w][r], ref_ram[w][r]) end end);

invariant "a key has one entry"
  forall k: key_t do
    !drained() |
    ((stash.valid & stash.key = k) ? 1 : 0) +
    ((ram[0][row_of(k, 0)].valid & ram[0][row_of(k, 0)].key = k) ? 1 : 0) +
    ((ram[1][row_of(k, 1)].valid & ram[1][row_of(k, 1)].key = k) ? 1 : 0) <= 1
  end;
