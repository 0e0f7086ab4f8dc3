-- CONSTANTS
const
  GROUPS: 2;
  PSN_MOD: 8;            -- scaled from 2^24
  BLOCK: 2;              -- scaled from 64
  BLOCKS: 2;             -- block slots per group, scaled from 8
  WINDOW: 4;             -- BLOCK * BLOCKS
  TAGS: 4;               -- PSN_MOD / BLOCK
  STREAM: 6;             -- PSNs 0 to 5 of the tracked group, the third block reuses slot 0
  TRACKED: 0;            -- group whose frames carry the protocol
  OTHER: 1;              -- group whose frames are duplicates, it only competes for issue and the port

-- TYPES
type
  scratch_t: -64..64;
  group_t: 0..GROUPS-1;
  psn_t: 0..PSN_MOD-1;
  slot_t: 0..BLOCKS-1;
  lane_t: 0..BLOCK-1;
  tag_t: 0..TAGS-1;
  bits_t: 0..3;

  kind_t: enum { ADVANCE, PLACED, SEGMENT, CONFIRM, SYNC, EXPIRY };
  psn_state_t: enum { MISSING, RECEIVED, COMPLETE };
  range_t: enum { IDLE, ARMED, WAIT };

  -- loss bitmap word: the block's tag and the state of each PSN in it
  word_t: record
    tag: tag_t;            -- undefined until the slot is first written
    state: array [lane_t] of psn_state_t;
  end;

  event_t: record
    kind: kind_t;
    group: group_t;
    psn: psn_t;            -- next PSN for SYNC, block base for CONFIRM, EXPIRY and ADVANCE
    slot: slot_t;          -- EXPIRY
    bits: bits_t;          -- CONFIRM
    released: boolean;     -- CONFIRM
  end;

  stage_t: record
    valid: boolean;
    event: event_t;
  end;

  queue_t: record
    full: boolean;
    event: event_t;
  end;

  flops_t: record
    base: psn_t;
    highest: psn_t;
    full: array [slot_t] of boolean;      -- block-full summary
    range: array [slot_t] of range_t;     -- pending-range table
    advance: boolean;                     -- base entered a block it has not read
  end;

  reference_t: record
    base: psn_t;
    highest: psn_t;
    state: array [psn_t] of psn_state_t;
    range: array [slot_t] of range_t;
  end;

-- STATE
var
  ram: array [group_t] of array [slot_t] of word_t;
  flops: array [group_t] of flops_t;
  wheel: array [group_t] of array [slot_t] of boolean;

  -- pipeline registers behind the issue stage
  read: stage_t;
  compute: stage_t;
  write: stage_t;
  issued: boolean;                        -- an event issued in the last cycle

  -- event sources: frames and placements share one queue, the wheel has its own
  frames: queue_t;
  expiries: queue_t;

  -- checker state
  reference: array [group_t] of reference_t;

-- PSN ARITHMETIC
function wrap(x: scratch_t): psn_t;
begin
  return (x % PSN_MOD + PSN_MOD) % PSN_MOD;
end;

function offset(a: psn_t; b: psn_t): scratch_t;
var
  d: scratch_t;
begin
  d := wrap(a - b);
  if d >= PSN_MOD / 2 then
    return d - PSN_MOD;
  end;
  return d;
end;

function block_of(p: psn_t): psn_t;
begin
  return p - p % BLOCK;
end;

function slot_of(p: psn_t): slot_t;
begin
  return (p / BLOCK) % BLOCKS;
end;

function tag_of(p: psn_t): tag_t;
begin
  return p / BLOCK;
end;

function bit(bits: bits_t; j: scratch_t): boolean;
begin
  return (bits >> j) % 2 = 1;
end;

function with_bit(bits: bits_t; j: scratch_t): bits_t;
begin
  if bit(bits, j) then
    return bits;
  end;
  return bits + (1 << j);
end;

function covers(bits: bits_t; missing: bits_t): boolean;
begin
  return forall j: lane_t do !bit(missing, j) | bit(bits, j) end;
end;

function inside(p: psn_t; base: psn_t): boolean;
begin
  return offset(p, block_of(base)) >= 0 & offset(p, block_of(base)) < WINDOW;
end;

-- p is seen when it lies between the base and the highest PSN seen
function seen(p: psn_t; highest: psn_t; base: psn_t): boolean;
begin
  return offset(p, base) >= 0 & offset(p, base) <= offset(highest, base);
end;

function ahead(p: psn_t; highest: psn_t; base: psn_t): boolean;
begin
  return offset(p, base) > offset(highest, base);
end;

function slot_block(base: psn_t; s: slot_t): psn_t;
var
  first: psn_t;
begin
  first := block_of(base);
  if slot_of(first) = s then
    return first;
  end;
  return wrap(first + BLOCK);
end;

-- a SYNC carries the next PSN, so its block is that of the PSN before
function event_block(e: event_t): psn_t;
begin
  if e.kind = SYNC then
    return block_of(wrap(e.psn - 1));
  end;
  return block_of(e.psn);
end;

-- REFERENCE
-- Every event is applied here at once when it issues, in issue order.
function ref_missing(g: group_t; p: psn_t): boolean;
begin
  return seen(p, reference[g].highest, reference[g].base) & reference[g].state[p] = MISSING;
end;

function ref_block_missing(g: group_t; b: psn_t): bits_t;
var
  bits: bits_t;
begin
  bits := 0;
  for j := 0 to BLOCK - 1 do
    if ref_missing(g, wrap(b + j)) then
      bits := with_bit(bits, j);
    end;
  end;
  return bits;
end;

procedure ref_settle(g: group_t);
var
  b: psn_t;
begin
  alias r: reference[g] do
    while r.state[r.base] = COMPLETE do
      r.state[r.base] := MISSING;
      r.base := wrap(r.base + 1);
      if r.base % BLOCK = 0 then
        r.range[slot_of(wrap(r.base - 1))] := IDLE;
      end;
    end;
    for k := 0 to BLOCKS - 1 do
      b := wrap(block_of(r.base) + k * BLOCK);
      if ref_block_missing(g, b) = 0 then
        r.range[slot_of(b)] := IDLE;
      end;
    end;
  end;
end;

procedure ref_see(g: group_t; h: psn_t; include: boolean);
var
  q: psn_t;
begin
  alias r: reference[g] do
    q := wrap(r.highest + 1);
    while q != h do
      r.range[slot_of(q)] := ARMED;
      q := wrap(q + 1);
    end;
    if include then
      r.range[slot_of(h)] := ARMED;
    end;
    r.highest := h;
  end;
end;

procedure ref_apply(e: event_t);
var
  missing: bits_t;
  g: group_t;
begin
  g := e.group;
  alias r: reference[g] do
    if !inside(event_block(e), r.base) then
      return;
    end;
    switch e.kind
    case SEGMENT:
      if offset(e.psn, r.base) >= 0 & r.state[e.psn] = MISSING then
        if ahead(e.psn, r.highest, r.base) then
          ref_see(g, e.psn, false);
        end;
        r.state[e.psn] := RECEIVED;
        ref_settle(g);
      end;
    case PLACED:
      r.state[e.psn] := COMPLETE;
      ref_settle(g);
    case CONFIRM:
      missing := ref_block_missing(g, e.psn);
      if e.released then
        for j := 0 to BLOCK - 1 do
          if bit(e.bits, j) & bit(missing, j) then
            r.state[wrap(e.psn + j)] := COMPLETE;
          end;
        end;
        ref_settle(g);
      elsif missing != 0 & r.range[slot_of(e.psn)] = ARMED & covers(e.bits, missing) then
        r.range[slot_of(e.psn)] := WAIT;
      end;
    case SYNC:
      if ahead(wrap(e.psn - 1), r.highest, r.base) then
        ref_see(g, wrap(e.psn - 1), true);
      end;
    case EXPIRY:
      if ref_block_missing(g, e.psn) = 0 then
        r.range[slot_of(e.psn)] := IDLE;
      else
        r.range[slot_of(e.psn)] := WAIT;
      end;
    case ADVANCE:
    end;
  end;
end;

-- TABLES
function lookup(w: word_t; p: psn_t): psn_state_t;
begin
  -- a word whose tag does not match reads as empty
  if isundefined(w.tag) then
    return MISSING;
  end;
  if w.tag != tag_of(p) then
    return MISSING;
  end;
  return w.state[p % BLOCK];
end;

function word_missing(g: group_t; w: word_t; b: psn_t): bits_t;
var
  bits: bits_t;
  p: psn_t;
begin
  bits := 0;
  for j := 0 to BLOCK - 1 do
    p := wrap(b + j);
    if seen(p, flops[g].highest, flops[g].base) & lookup(w, p) = MISSING then
      bits := with_bit(bits, j);
    end;
  end;
  return bits;
end;

procedure arm(g: group_t; s: slot_t; state: range_t);
begin
  flops[g].range[s] := state;
  wheel[g][s] := true;
end;

procedure cancel(g: group_t; s: slot_t);
begin
  flops[g].range[s] := IDLE;
  wheel[g][s] := false;
end;

-- blocks that gain missing PSNs have their ranges armed
procedure open_gap(g: group_t; h: psn_t; include: boolean);
var
  q: psn_t;
  gained: array [slot_t] of boolean;
begin
  for s: slot_t do
    gained[s] := false;
  end;
  alias f: flops[g] do
    q := wrap(f.highest + 1);
    while q != h do
      gained[slot_of(q)] := true;
      q := wrap(q + 1);
    end;
    if include then
      gained[slot_of(h)] := true;
    end;
    f.highest := h;
  end;
  for s: slot_t do
    if gained[s] then
      cover "new gap re-arms a waiting range" flops[g].range[s] = WAIT;
      arm(g, s, ARMED);
    end;
  end;
end;

-- base moves over completed PSNs of the word just written, then over full blocks
procedure advance(g: group_t; w: word_t; b: psn_t);
var
  p: psn_t;
  moving: boolean;
begin
  alias f: flops[g] do
    if block_of(f.base) != b then
      return;
    end;
    moving := true;
    while moving do
      p := f.base;
      if block_of(p) = b then
        moving := lookup(w, p) = COMPLETE;
      else
        moving := f.full[slot_of(p)];
      end;
      if moving then
        assert offset(p, reference[g].base) < 0 "base passes an incomplete PSN";
        f.base := wrap(p + 1);
        if f.base % BLOCK = 0 then
          f.full[slot_of(p)] := false;
          cancel(g, slot_of(p));
        end;
      end;
    end;

    -- the next block was not read, a second pass finds its first incomplete PSN
    if block_of(f.base) != b & seen(f.base, f.highest, f.base) then
      cover "base enters a block it has not read" true;
      f.advance := true;
    end;
  end;
end;

procedure write_back(e: event_t);
var
  w: word_t;
  b: psn_t;
  missing: bits_t;
  g: group_t;
begin
  g := e.group;
  b := event_block(e);
  w := ram[g][slot_of(b)];

  -- an event outside the window leaves the word as it is
  if !inside(b, flops[g].base) then
    return;
  end;

  -- a word left by an older block reads as empty
  if isundefined(w.tag) then
    w.tag := tag_of(b);
    for j: lane_t do
      w.state[j] := MISSING;
    end;
  elsif w.tag != tag_of(b) then
    w.tag := tag_of(b);
    for j: lane_t do
      w.state[j] := MISSING;
    end;
  end;

  alias f: flops[g] do
    switch e.kind
    case SEGMENT:
      if offset(e.psn, f.base) >= 0 & lookup(w, e.psn) = MISSING then
        if ahead(e.psn, f.highest, f.base) then
          open_gap(g, e.psn, false);
        end;
        w.state[e.psn % BLOCK] := RECEIVED;
      end;
    case PLACED:
      w.state[e.psn % BLOCK] := COMPLETE;
    case CONFIRM:
      missing := word_missing(g, w, b);
      if e.released then
        for j := 0 to BLOCK - 1 do
          if bit(e.bits, j) & bit(missing, j) then
            cover "RELEASED CONFIRM completes a PSN" true;
            w.state[j] := COMPLETE;
          end;
        end;
      elsif missing != 0 & f.range[slot_of(b)] = ARMED then
        if covers(e.bits, missing) then
          cover "CONFIRM moves a range to WAIT" true;
          arm(g, slot_of(b), WAIT);
        else
          cover "CONFIRM leaves a range armed for a PSN it does not cover" true;
        end;
      end;
    case SYNC:
      if ahead(wrap(e.psn - 1), f.highest, f.base) then
        open_gap(g, wrap(e.psn - 1), true);
      end;
    case EXPIRY:
      missing := word_missing(g, w, b);
      assert f.range[slot_of(b)] != IDLE "NACK timer of a canceled range";
      if missing = 0 then
        cancel(g, slot_of(b));
      else
        -- the NACK leaves here
        assert missing = ref_block_missing(g, b) "NACK bitmap differs from the reference";
        arm(g, slot_of(b), WAIT);
      end;
    case ADVANCE:
      f.advance := false;
    end;

    -- write the word, then move the base
    ram[g][slot_of(b)] := w;
    if forall j: lane_t do w.state[j] = COMPLETE end then
      f.full[slot_of(b)] := true;
    end;
    advance(g, w, b);

    -- a range with nothing missing is canceled
    if f.range[slot_of(b)] != IDLE & inside(b, f.base) then
      if word_missing(g, w, b) = 0 then
        cancel(g, slot_of(b));
      end;
    end;
  end;
end;

-- CHECKS
function group_busy(g: group_t): boolean;
begin
  return read.valid & read.event.group = g
       | compute.valid & compute.event.group = g
       | write.valid & write.event.group = g;
end;

function settled(g: group_t): boolean;
begin
  return !group_busy(g) & !flops[g].advance;
end;

procedure compare(g: group_t);
var
  p: psn_t;
begin
  assert flops[g].base = reference[g].base "lost update of the window base";
  assert flops[g].highest = reference[g].highest "lost update of the highest PSN";
  for s: slot_t do
    assert flops[g].range[s] = reference[g].range[s] "lost update of a pending range";
  end;
  for k := 0 to WINDOW - 1 do
    p := wrap(flops[g].base + k);
    if seen(p, flops[g].highest, flops[g].base) then
      assert lookup(ram[g][slot_of(p)], p) = reference[g].state[p] "lost update of the loss bitmap";
    end;
  end;
end;

-- a word is read at issue and written three cycles later, with no bypass
function writes_pending(g: group_t; s: slot_t): boolean;
begin
  return read.valid & read.event.group = g & slot_of(event_block(read.event)) = s
       | compute.valid & compute.event.group = g & slot_of(event_block(compute.event)) = s
       | write.valid & write.event.group = g & slot_of(event_block(write.event)) = s;
end;

-- ISSUE
function eligible(q: queue_t): boolean;
begin
  return q.full & !group_busy(q.event.group);
end;

-- fixed priority, NACK timers last so that a cancel meeting an expiry goes first
procedure pick(var e: event_t; var found: boolean);
begin
  found := false;
  for g: group_t do
    if !found & flops[g].advance & !group_busy(g) then
      undefine e;
      e.kind := ADVANCE;
      e.group := g;
      e.psn := block_of(flops[g].base);
      found := true;
    end;
  end;
  if !found & eligible(frames) then
    e := frames.event;
    if eligible(expiries) & e.kind = SEGMENT then
      cover "expiry meets its repair at issue"
        expiries.event.group = e.group & slot_of(e.psn) = expiries.event.slot
        & ref_block_missing(e.group, block_of(e.psn)) = with_bit(0, e.psn % BLOCK);
    end;
    undefine frames;
    frames.full := false;
    found := true;
  end;
  if !found & eligible(expiries) then
    e := expiries.event;
    undefine expiries;
    expiries.full := false;

    -- an expiry of a canceled range is dropped here
    if flops[e.group].range[e.slot] != IDLE then
      e.psn := slot_block(flops[e.group].base, e.slot);
      found := true;
      if frames.full & frames.event.kind = SEGMENT & frames.event.group = e.group then
        assert slot_of(frames.event.psn) != e.slot
             | ref_block_missing(e.group, e.psn) != with_bit(0, frames.event.psn % BLOCK)
          "expiry overtakes the repair that completes its block";
      end;
    else
      cover "expiry of a canceled range dropped" true;
    end;
  end;
end;

-- START
startstate "tracker reset"
begin
  for g: group_t do
    for s: slot_t do
      undefine ram[g][s];
      wheel[g][s] := false;
    end;
    undefine flops[g];
    flops[g].base := 0;
    flops[g].highest := PSN_MOD - 1;
    flops[g].advance := false;
    for s: slot_t do
      flops[g].full[s] := false;
      flops[g].range[s] := IDLE;
    end;

    undefine reference[g];
    reference[g].base := 0;
    reference[g].highest := PSN_MOD - 1;
    for p: psn_t do
      reference[g].state[p] := MISSING;
    end;
    for s: slot_t do
      reference[g].range[s] := IDLE;
    end;
  end;

  undefine read;
  read.valid := false;
  undefine compute;
  compute.valid := false;
  undefine write;
  write.valid := false;
  issued := false;

  undefine frames;
  frames.full := false;
  undefine expiries;
  expiries.full := false;
end;

-- CLOCK
-- One rule is one cycle. An event presents its RAM read in the issue cycle and writes
-- back three cycles later, so it may not issue while the write stage holds the port.
rule "clock"
  true
==>
var
  e: event_t;
  found: boolean;
  wrote: boolean;
  g: group_t;
begin
  -- issue, at most one event every two cycles
  found := false;
  if !issued & !write.valid then
    pick(e, found);
  end;
  cover "issue held back by a write-back" !issued & write.valid & (frames.full | expiries.full);
  if found then
    assert !write.valid "RAM read and write in one cycle";
    assert !writes_pending(e.group, slot_of(event_block(e))) "RAM word read before its last write";
    ref_apply(e);
  end;

  -- write back
  wrote := write.valid;
  if wrote then
    g := write.event.group;
    write_back(write.event);
  end;

  -- shift
  write := compute;
  compute := read;
  undefine read;
  read.valid := false;
  if found then
    read.valid := true;
    read.event := e;
  end;
  issued := found;

  if wrote then
    if settled(g) then
      compare(g);
    end;
  end;
end;

-- EVENT SOURCES
function placing(): boolean;
begin
  return exists p: psn_t do reference[TRACKED].state[p] = RECEIVED end;
end;

rule "duplicate arrives"
  !frames.full
==>
begin
  frames.full := true;
  frames.event.kind := SEGMENT;
  frames.event.group := OTHER;
  frames.event.psn := wrap(reference[OTHER].base - 1);
end;

-- one placement is in flight at a time
ruleset p: psn_t do
  rule "segment arrives"
    !frames.full & p < STREAM & !placing()
    & (inside(p, reference[TRACKED].base) | offset(p, reference[TRACKED].base) = -1)
  ==>
  begin
    frames.full := true;
    frames.event.kind := SEGMENT;
    frames.event.group := TRACKED;
    frames.event.psn := p;
  end;

  rule "placement done"
    !frames.full & reference[TRACKED].state[p] = RECEIVED
  ==>
  begin
    frames.full := true;
    frames.event.kind := PLACED;
    frames.event.group := TRACKED;
    frames.event.psn := p;
  end;

  rule "SYNC arrives"
    !frames.full & p > 0 & p <= STREAM
    & ahead(wrap(p - 1), reference[TRACKED].highest, reference[TRACKED].base)
    & inside(wrap(p - 1), reference[TRACKED].base)
  ==>
  begin
    frames.full := true;
    frames.event.kind := SYNC;
    frames.event.group := TRACKED;
    frames.event.psn := p;
  end;
end;

-- a CONFIRM lists PSNs that this node misses or missed when it was sent
ruleset s: slot_t; bits: bits_t; released: boolean do
  rule "CONFIRM arrives"
    !frames.full & bits != 0
    & covers(ref_block_missing(TRACKED, slot_block(reference[TRACKED].base, s)), bits)
  ==>
  begin
    frames.full := true;
    frames.event.kind := CONFIRM;
    frames.event.group := TRACKED;
    frames.event.psn := slot_block(reference[TRACKED].base, s);
    frames.event.bits := bits;
    frames.event.released := released;
  end;
end;

ruleset g: group_t; s: slot_t do
  rule "timer wheel drains a slot"
    !expiries.full & wheel[g][s]
  ==>
  begin
    expiries.full := true;
    expiries.event.kind := EXPIRY;
    expiries.event.group := g;
    expiries.event.slot := s;
    wheel[g][s] := false;
  end;
end;

-- PROPERTIES
invariant "an armed range has a timer"
  forall g: group_t do
    forall s: slot_t do
      settled(g) & flops[g].range[s] != IDLE
      -> wheel[g][s] | expiries.full & expiries.event.group = g & expiries.event.slot = s
    end
  end;

liveness "every event is taken"
  !read.valid & !compute.valid & !write.valid & !frames.full & !expiries.full;
