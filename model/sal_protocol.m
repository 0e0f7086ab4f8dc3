-- CONSTANTS
const
  PSN_MOD: 16;           -- scaled from 2^24
  BLOCK: 2;              -- scaled from 64
  BLOCKS: 2;             -- window blocks, scaled from 8
  WINDOW: 4;             -- BLOCK * BLOCKS
  RING: 4;               -- host ring entries at the source and at every node
  START: 13;             -- first PSN, unaligned and three short of the wrap
  SEGMENTS: 5;
  FAULT_BUDGET: 2;       -- lost frames, node resets and software stalls
  DUP_BUDGET: 1;
  RESET_LIMIT: 1;
  STALL_LIMIT: 1;

  -- tracker numbers
  ROOT_NODE: 0;
  ROOT_LEAF: 1;
  MID_NODE: 2;
  MID_LEAF: 3;
  SLOW_NODE: 3;          -- its software can stall

  -- aggregator numbers and their inputs
  ROOT: 0;
  MID: 1;
  OWN_INPUT: 0;
  LEAF_INPUT: 1;
  MID_INPUT: 2;

  -- links that hold frames in flight
  MID_LINK: 0;
  SOURCE_LINK: 1;

  -- fate of one multicast frame
  DELIVERED: 0;
  LOST_AT: 1;            -- 1 to 4: lost at node fate - 1
  TWICE_AT: 5;           -- 5 to 8: taken twice by node fate - 5
  ACK_LOST_AT: 9;        -- 9 and 10: taken, the ACK of leaf 2 * (fate - 9) + 1 lost
  LOST_EVERYWHERE: 11;

-- TYPES
type
  scratch_t: -256..256;
  psn_t: 0..PSN_MOD-1;
  count_t: 0..SEGMENTS;
  segment_t: 0..SEGMENTS-1;
  bits_t: 0..3;
  slot_t: 0..WINDOW-1;
  block_t: 0..BLOCKS-1;
  tracker_t: 0..3;
  aggregator_t: 0..1;
  input_t: 0..2;
  link_t: 0..1;
  fate_t: 0..11;

  kind_t: enum { DATA, REPAIR, SYNC, CONFIRM };
  mode_t: enum { DOWN, JOIN, RUN };
  range_t: enum { IDLE, ARMED, WAIT };

  frame_t: record
    kind: kind_t;
    psn: psn_t;
    bits: bits_t;            -- CONFIRM
    released: boolean;       -- CONFIRM
  end;

  ack_t: record
    psn: psn_t;              -- undefined while the link carries no ACK
    partial: boolean;
  end;

  nack_t: record
    full: boolean;
    base: psn_t;
    bits: bits_t;
  end;

  source_t: record
    next: count_t;
    cumack: count_t;
    partial: boolean;        -- flag of the last ACK from the root
    producer: count_t;
    job: segment_t;          -- repair fetch in flight
    pending: array [segment_t] of boolean;
    held: array [segment_t] of boolean;
  end;

  tracker_state_t: record
    mode: mode_t;
    base: psn_t;
    highest: psn_t;
    consumer: psn_t;
    stalled: boolean;
    done: array [slot_t] of boolean;
    range: array [block_t] of range_t;
  end;

  child_t: record
    alive: boolean;          -- counted in the minimum
    known: boolean;
    ack: psn_t;
    partial: boolean;
  end;

  aggregator_state_t: record
    gate: boolean;
    reported: psn_t;
    partial: boolean;
    child: array [input_t] of child_t;
    held: array [psn_t] of boolean;
  end;

-- STATE
var
  source: source_t;
  tracker: array [tracker_t] of tracker_state_t;
  aggregator: array [aggregator_t] of aggregator_state_t;
  ack: array [link_t] of ack_t;        -- a newer ACK replaces the one in flight
  nack: array [link_t] of nack_t;
  faults: 0..FAULT_BUDGET;
  dups: 0..DUP_BUDGET;
  resets: 0..RESET_LIMIT;
  stalls: 0..STALL_LIMIT;

  -- checker state
  completed: array [tracker_t] of array [segment_t] of boolean;
  joined: array [tracker_t] of count_t;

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

function wire(i: scratch_t): psn_t;
begin
  return wrap(START + i);
end;

function position(p: psn_t): scratch_t;
begin
  return wrap(p - START);
end;

function block_of(p: psn_t): psn_t;
begin
  return p - p % BLOCK;
end;

function block_slot(p: psn_t): block_t;
begin
  return (p / BLOCK) % BLOCKS;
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

function merge_bits(a: bits_t; b: bits_t): bits_t;
var
  bits: bits_t;
begin
  bits := a;
  for j := 0 to BLOCK - 1 do
    if bit(b, j) then
      bits := with_bit(bits, j);
    end;
  end;
  return bits;
end;

-- TOPOLOGY
function is_leaf(t: tracker_t): boolean;
begin
  return t = ROOT_LEAF | t = MID_LEAF;
end;

function home(t: tracker_t): aggregator_t;
begin
  return t / 2;
end;

function upstream(a: aggregator_t): link_t;
begin
  if a = ROOT then
    return SOURCE_LINK;
  end;
  return MID_LINK;
end;

function configured(a: aggregator_t; i: input_t): boolean;
begin
  return a = ROOT | i != MID_INPUT;
end;

function input_node(a: aggregator_t; i: input_t): tracker_t;
begin
  if i = OWN_INPUT then
    return 2 * a;
  elsif i = LEAF_INPUT then
    return 2 * a + 1;
  end;
  return MID_NODE;
end;

function node_down(a: aggregator_t): boolean;
begin
  return tracker[2 * a].mode = DOWN;
end;

-- FAULTS
-- With no fault left, which kinds were spent no longer matters, so the kind
-- counters are set to their limits to merge those states.
procedure count_fault();
begin
  faults := faults + 1;
  if faults = FAULT_BUDGET then
    resets := RESET_LIMIT;
    stalls := STALL_LIMIT;
  end;
end;

-- SOURCE
function window_open(): boolean;
var
  floor: scratch_t;
begin
  floor := source.cumack - wire(source.cumack) % BLOCK;
  return source.next - floor < WINDOW;
end;

procedure release();
var
  released: scratch_t;
  refill: scratch_t;
begin
  -- ring entries stay held while a repair fetch still reads them
  released := source.cumack;
  if !isundefined(source.job) then
    if source.job < released then
      released := source.job;
    end;
  end;

  -- software refills every released entry at once
  refill := released + RING;
  if refill > SEGMENTS then
    refill := SEGMENTS;
  end;
  if refill > source.producer then
    source.producer := refill;
  end;
end;

procedure start_fetch();
begin
  if isundefined(source.job) then
    for i: segment_t do
      if isundefined(source.job) & source.pending[i] then
        source.pending[i] := false;
        source.job := i;
      end;
    end;
  end;
end;

procedure source_ack(v: psn_t; partial: boolean);
var
  acked: scratch_t;
begin
  acked := source.cumack + offset(v, wire(source.cumack));
  if acked > source.next then
    error "ACK beyond the next PSN";
  end;
  if acked < source.cumack then
    return;
  end;
  source.partial := partial;
  if acked = source.cumack then
    return;
  end;

  if !isundefined(source.job) then
    cover "REPAIR fetch outlives the cumulative ACK" source.job < acked;
  end;
  source.cumack := acked;
  for i: segment_t do
    if i < acked then
      source.pending[i] := false;
      source.held[i] := false;
    end;
  end;
  release();
end;

procedure source_nack(base: psn_t; bits: bits_t; var live: bits_t; var gone: bits_t);
var
  p: psn_t;
  o: scratch_t;
begin
  if base % BLOCK != 0 then
    error "unaligned NACK at the source";
  end;

  -- classify every bit
  live := 0;
  gone := 0;
  for j := 0 to BLOCK - 1 do
    if bit(bits, j) then
      p := wrap(base + j);
      o := offset(p, wire(source.cumack));
      if o < 0 then
        cover "NACK for a released PSN" true;
        gone := with_bit(gone, j);
      elsif source.cumack + o < source.next then
        live := with_bit(live, j);
        if !source.held[source.cumack + o] then
          source.pending[source.cumack + o] := true;
          source.held[source.cumack + o] := true;
        else
          cover "held PSN confirmed but not repaired" true;
        end;
      else
        error "NACK for a PSN at or beyond the next PSN";
      end;
    end;
  end;
  start_fetch();
end;

-- TRACKER
function missing(t: tracker_t; p: psn_t): boolean;
begin
  return offset(p, tracker[t].base) >= 0
       & offset(p, tracker[t].highest) <= 0
       & !tracker[t].done[p % WINDOW];
end;

function block_missing(t: tracker_t; b: psn_t): bits_t;
var
  bits: bits_t;
begin
  bits := 0;
  for j := 0 to BLOCK - 1 do
    if missing(t, wrap(b + j)) then
      bits := with_bit(bits, j);
    end;
  end;
  return bits;
end;

function window_block(t: tracker_t; k: block_t): psn_t;
var
  first: psn_t;
begin
  first := block_of(tracker[t].base);
  return wrap(first + ((k - block_slot(first) + BLOCKS) % BLOCKS) * BLOCK);
end;

function ack_value(t: tracker_t): psn_t;
var
  a: scratch_t;
begin
  -- the source may never run past a ring slot that software has not consumed
  a := offset(tracker[t].base, tracker[t].consumer);
  if a > RING - WINDOW then
    a := RING - WINDOW;
  end;
  return wrap(tracker[t].consumer + a);
end;

procedure settle(t: tracker_t);
var
  b: psn_t;
begin
  alias r: tracker[t] do
    -- base passes completed PSNs
    while r.done[r.base % WINDOW] do
      r.done[r.base % WINDOW] := false;
      r.base := wrap(r.base + 1);
      if r.base % BLOCK = 0 then
        r.range[block_slot(wrap(r.base - 1))] := IDLE;
      end;
    end;
    if offset(r.highest, r.base) < -1 then
      r.highest := wrap(r.base - 1);
    end;
    if !r.stalled then
      r.consumer := r.base;
    end;

    -- ranges with nothing missing go idle
    for k := 0 to BLOCKS - 1 do
      b := wrap(block_of(r.base) + k * BLOCK);
      if r.range[block_slot(b)] != IDLE then
        if block_missing(t, b) = 0 then
          r.range[block_slot(b)] := IDLE;
        end;
      end;
    end;
  end;
end;

procedure finish(t: tracker_t; p: psn_t; lost: boolean);
var
  i: scratch_t;
begin
  alias r: tracker[t] do
    assert offset(p, r.consumer) >= 0 & offset(p, r.consumer) < RING "completion overwrites an unconsumed ring slot";
    assert !r.done[p % WINDOW] "completion of a PSN already complete in the window";
    i := position(p);
    assert i < SEGMENTS "completion of a PSN that was never produced";
    assert !completed[t][i] "PSN completed twice";
    if lost then
      assert i < source.cumack "PSN completed as LOST before the source released it";
    end;
    completed[t][i] := true;
    r.done[p % WINDOW] := true;
  end;
  settle(t);
end;

procedure see(t: tracker_t; h: psn_t; include: boolean);
var
  q: psn_t;
begin
  alias r: tracker[t] do
    q := wrap(r.highest + 1);
    while q != h do
      r.range[block_slot(q)] := ARMED;
      q := wrap(q + 1);
    end;
    if include then
      r.range[block_slot(h)] := ARMED;
    end;
    r.highest := h;
  end;
end;

procedure skip_released(t: tracker_t; p: psn_t);
var
  target: psn_t;
begin
  -- p was sent, so everything below target is behind the cumulative ACK
  target := wrap(block_of(p) - WINDOW + BLOCK);
  while offset(target, tracker[t].base) > 0
      & offset(tracker[t].base, tracker[t].consumer) < RING do
    cover "PSN beyond the window completes older PSNs as LOST" true;
    finish(t, tracker[t].base, true);
  end;
end;

procedure join(t: tracker_t; p: psn_t);
begin
  alias r: tracker[t] do
    r.mode := RUN;
    r.base := p;
    r.highest := wrap(p - 1);
    r.consumer := p;
    r.stalled := false;
    for s: slot_t do
      r.done[s] := false;
    end;
    for k: block_t do
      r.range[k] := IDLE;
    end;
  end;
  joined[t] := position(p);
end;

procedure take_segment(t: tracker_t; p: psn_t);
begin
  alias r: tracker[t] do
    if offset(p, r.base) < 0 then
      return;
    end;

    -- beyond the window
    if offset(p, block_of(r.base)) >= WINDOW then
      skip_released(t, p);
      if offset(p, block_of(r.base)) >= WINDOW then
        return;
      end;
    end;

    if r.done[p % WINDOW] then
      return;
    end;
    if offset(p, r.highest) > 0 then
      see(t, p, false);
    end;

    -- receive ring full, the PSN stays missing
    if offset(p, r.consumer) >= RING then
      cover "receive ring limit keeps a PSN missing" true;
      r.range[block_slot(p)] := ARMED;
      return;
    end;

    finish(t, p, false);
  end;
end;

procedure take_sync(t: tracker_t; n: psn_t);
var
  h: psn_t;
  limit: psn_t;
begin
  alias r: tracker[t] do
    h := wrap(n - 1);
    if offset(h, r.highest) <= 0 then
      return;
    end;

    if offset(h, block_of(r.base)) >= WINDOW then
      skip_released(t, h);
    end;
    limit := h;
    if offset(h, block_of(r.base)) >= WINDOW then
      limit := wrap(block_of(r.base) + WINDOW - 1);
    end;
    if offset(limit, r.consumer) >= RING then
      limit := wrap(r.consumer + RING - 1);
    end;
    if offset(limit, r.highest) > 0 then
      cover "SYNC opens a gap" true;
      see(t, limit, true);
    end;
  end;
end;

procedure take_confirm(t: tracker_t; base: psn_t; bits: bits_t; released: boolean);
var
  p: psn_t;
begin
  if base % BLOCK != 0 then
    error "unaligned CONFIRM";
  end;

  -- a CONFIRM that covers every missing PSN of its block moves the range to WAIT
  if !released then
    if offset(base, block_of(tracker[t].base)) >= 0 & offset(base, block_of(tracker[t].base)) < WINDOW then
      if tracker[t].range[block_slot(base)] = ARMED & block_missing(t, base) != 0 then
        if merge_bits(block_missing(t, base), bits) = bits then
          cover "CONFIRM moves a range to WAIT" true;
          tracker[t].range[block_slot(base)] := WAIT;
        end;
      end;
    end;
    return;
  end;

  for j := 0 to BLOCK - 1 do
    p := wrap(base + j);
    if bit(bits, j) & missing(t, p) then
      if offset(p, tracker[t].consumer) < RING then
        cover "RELEASED CONFIRM completes a PSN as LOST" true;
        finish(t, p, true);
      end;
    end;
  end;
end;

-- AGGREGATOR
function has_live(a: aggregator_t): boolean;
begin
  return exists i: input_t do
    configured(a, i) & aggregator[a].child[i].alive & aggregator[a].child[i].known
  end;
end;

function minimum(a: aggregator_t): psn_t;
var
  best: psn_t;
  first: boolean;
begin
  first := true;
  for i: input_t do
    if configured(a, i) then
      if aggregator[a].child[i].alive & aggregator[a].child[i].known then
        if first then
          best := aggregator[a].child[i].ack;
          first := false;
        elsif offset(aggregator[a].child[i].ack, best) < 0 then
          best := aggregator[a].child[i].ack;
        end;
      end;
    end;
  end;
  return best;
end;

function partial(a: aggregator_t): boolean;
begin
  return exists i: input_t do
    configured(a, i) & (!aggregator[a].child[i].alive | aggregator[a].child[i].partial)
  end;
end;

procedure report(a: aggregator_t; again: boolean);
var
  m: psn_t;
  p: boolean;
begin
  alias g: aggregator[a] do
    if node_down(a) | !g.gate | !has_live(a) then
      return;
    end;
    m := minimum(a);
    p := partial(a);
    if isundefined(g.reported) then
      ack[upstream(a)].psn := m;
      ack[upstream(a)].partial := p;
    else
      assert offset(m, g.reported) >= 0 "aggregator minimum moved backwards";
      if again | m != g.reported | p != g.partial then
        ack[upstream(a)].psn := m;
        ack[upstream(a)].partial := p;
      end;
    end;
    g.reported := m;
    g.partial := p;
  end;
end;

procedure open_gate(a: aggregator_t);
begin
  if !aggregator[a].gate then
    if forall i: input_t do
         !configured(a, i) | !aggregator[a].child[i].alive | aggregator[a].child[i].known
       end then
      cover "restart gate opens" true;
      aggregator[a].gate := true;
    end;
  end;
end;

procedure child_ack(a: aggregator_t; i: input_t; v: psn_t; flagged: boolean);
begin
  if node_down(a) then
    return;
  end;

  -- a child ACK counts only against the node's own base and highest PSN
  if i != OWN_INPUT then
    if tracker[2 * a].mode != RUN then
      cover "child ACK ignored before the node has a base" true;
      return;
    end;
    if offset(v, wrap(tracker[2 * a].highest + 1)) > 0 then
      cover "child ACK beyond the node's h + 1 ignored" true;
      return;
    end;
  end;

  alias g: aggregator[a] do
    alias c: g.child[i] do
      if !c.alive then
        -- a dropped input is counted again once it has caught up, and until
        -- then it keeps nothing
        if isundefined(g.reported) then
          c.alive := true;
        elsif offset(v, g.reported) >= 0 then
          cover "dropped input counted again" true;
          c.alive := true;
        end;
        if c.alive then
          c.known := true;
          c.ack := v;
          c.partial := flagged;
        end;
      elsif !c.known then
        -- a first report may lie up to one window behind the reported minimum
        if isundefined(g.reported) | offset(v, g.reported) >= -WINDOW then
          c.known := true;
          c.ack := v;
          c.partial := flagged;
        end;
      elsif offset(v, c.ack) >= 0 then
        c.ack := v;
        c.partial := flagged;
      end;
    end;
  end;
  open_gate(a);
  report(a, false);
end;

procedure child_nack(a: aggregator_t; base: psn_t; bits: bits_t);
var
  fresh: bits_t;
  p: psn_t;
begin
  if node_down(a) then
    return;
  end;
  if base % BLOCK != 0 then
    error "unaligned NACK at an aggregator";
  end;

  fresh := 0;
  for j := 0 to BLOCK - 1 do
    p := wrap(base + j);
    if bit(bits, j) & !aggregator[a].held[p] then
      fresh := with_bit(fresh, j);
      aggregator[a].held[p] := true;
    elsif bit(bits, j) then
      cover "NACK filter holds a PSN" true;
    end;
  end;
  if fresh != 0 then
    alias n: nack[upstream(a)] do
      assert !n.full "NACK forwarded into a busy link";
      n.full := true;
      n.base := base;
      n.bits := fresh;
    end;
  end;
end;

procedure restart_aggregator(a: aggregator_t);
begin
  alias g: aggregator[a] do
    g.gate := false;
    undefine g.reported;
    undefine g.partial;
    for i: input_t do
      undefine g.child[i];
      if configured(a, i) then
        g.child[i].alive := true;
        g.child[i].known := false;
      end;
    end;
    for p: psn_t do
      g.held[p] := false;
    end;
  end;
end;

function silent(a: aggregator_t; i: input_t): boolean;
begin
  if i = MID_INPUT then
    return node_down(MID) | !aggregator[MID].gate;
  end;
  return tracker[input_node(a, i)].mode != RUN;
end;

function counted(t: tracker_t): boolean;
var
  i: input_t;
begin
  if tracker[t].mode != RUN then
    return false;
  end;
  if is_leaf(t) then
    i := LEAF_INPUT;
  else
    i := OWN_INPUT;
  end;
  if !aggregator[home(t)].child[i].alive then
    return false;
  end;
  return home(t) = ROOT | aggregator[ROOT].child[MID_INPUT].alive;
end;

-- NODE EVENTS
procedure send_ack(t: tracker_t; again: boolean; lost: boolean);
begin
  if lost then
    count_fault();
  elsif is_leaf(t) then
    child_ack(home(t), LEAF_INPUT, ack_value(t), false);
  else
    child_ack(home(t), OWN_INPUT, ack_value(t), false);
    if again then
      report(home(t), true);
    end;
  end;
end;

procedure take_frame(t: tracker_t; f: frame_t; ack_lost: boolean);
var
  running: boolean;
  before: psn_t;
begin
  if tracker[t].mode = DOWN then
    return;
  end;
  running := tracker[t].mode = RUN;
  if running then
    before := ack_value(t);
  end;

  switch f.kind
  case DATA:
    if tracker[t].mode = JOIN then
      join(t, f.psn);
    end;
    take_segment(t, f.psn);
  case REPAIR:
    -- an old REPAIR never sets the base of a joining node
    if tracker[t].mode = RUN then
      take_segment(t, f.psn);
    end;
  case SYNC:
    if tracker[t].mode = JOIN then
      cover "SYNC gives a joining node its base" true;
      join(t, f.psn);
    else
      take_sync(t, f.psn);
    end;
  case CONFIRM:
    if tracker[t].mode = RUN then
      take_confirm(t, f.psn, f.bits, f.released);
    end;
  end;

  -- a SYNC repeats the ACK even when it has not changed
  if tracker[t].mode = RUN then
    if f.kind = SYNC | !running then
      send_ack(t, f.kind = SYNC, ack_lost);
    elsif before != ack_value(t) then
      send_ack(t, false, ack_lost);
    end;
  end;
end;

-- MULTICAST
function affordable(fate: fate_t): boolean;
begin
  if fate = DELIVERED then
    return true;
  elsif fate = LOST_EVERYWHERE then
    return faults < FAULT_BUDGET;
  elsif fate < TWICE_AT then
    return faults < FAULT_BUDGET & tracker[fate - LOST_AT].mode != DOWN;
  elsif fate < ACK_LOST_AT then
    return dups < DUP_BUDGET & tracker[fate - TWICE_AT].mode != DOWN;
  end;
  return faults < FAULT_BUDGET & tracker[2 * (fate - ACK_LOST_AT) + 1].mode != DOWN;
end;

procedure multicast(kind: kind_t; psn: psn_t; bits: bits_t; released: boolean; fate: fate_t);
var
  f: frame_t;
begin
  f.kind := kind;
  f.psn := psn;
  if kind = CONFIRM then
    f.bits := bits;
    f.released := released;
  end;

  if fate = LOST_EVERYWHERE then
    count_fault();
    return;
  end;

  for t: tracker_t do
    if fate = t + LOST_AT then
      count_fault();
    else
      take_frame(t, f, fate >= ACK_LOST_AT & t = 2 * (fate - ACK_LOST_AT) + 1);
      if fate = t + TWICE_AT then
        take_frame(t, f, false);
        dups := dups + 1;
      end;
    end;
  end;
end;

-- START AND END
function finished(): boolean;
begin
  if source.cumack != SEGMENTS then
    return false;
  end;
  for t: tracker_t do
    if tracker[t].mode = DOWN then
      return false;
    end;
    if tracker[t].mode = RUN then
      for i: segment_t do
        if i >= joined[t] & !completed[t][i] then
          return false;
        end;
      end;
    end;
  end;
  return true;
end;

function quiet(): boolean;
begin
  return isundefined(source.job)
       & (forall l: link_t do isundefined(ack[l].psn) & !nack[l].full end);
end;

function source_holding(): boolean;
begin
  return exists i: segment_t do source.held[i] end;
end;

function filter_holding(): boolean;
begin
  return exists a: aggregator_t do exists p: psn_t do aggregator[a].held[p] end end;
end;

procedure clear_ack(l: link_t);
begin
  undefine ack[l];
end;

procedure clear_nack(l: link_t);
begin
  undefine nack[l];
  nack[l].full := false;
end;

procedure open_group();
begin
  undefine source;
  source.next := 0;
  source.cumack := 0;
  source.partial := false;
  source.producer := 0;
  for i: segment_t do
    source.pending[i] := false;
    source.held[i] := false;
  end;
  release();

  for t: tracker_t do
    undefine tracker[t];
    join(t, wire(0));
    for i: segment_t do
      completed[t][i] := false;
    end;
  end;

  for a: aggregator_t do
    restart_aggregator(a);
    aggregator[a].gate := true;
    aggregator[a].reported := wire(0);
    aggregator[a].partial := false;
    for i: input_t do
      if configured(a, i) then
        aggregator[a].child[i].known := true;
        aggregator[a].child[i].ack := wire(0);
        aggregator[a].child[i].partial := false;
      end;
    end;
  end;

  for l: link_t do
    clear_ack(l);
    clear_nack(l);
  end;
  faults := 0;
  dups := 0;
  resets := 0;
  stalls := 0;
end;

startstate "group opened"
begin
  open_group();
end;

rule "group closed and opened again"
  quiet() & finished()
==>
begin
  open_group();
end;

-- SOURCE RULES
ruleset fate: fate_t do
  rule "source sends DATA"
    source.next < source.producer & window_open() & affordable(fate)
  ==>
  begin
    source.next := source.next + 1;
    multicast(DATA, wire(source.next - 1), 0, false, fate);
  end;

  rule "source sends REPAIR"
    !isundefined(source.job) & affordable(fate)
  ==>
  var
    p: psn_t;
  begin
    assert source.job + RING >= source.producer "REPAIR reads a ring entry that software has refilled";
    p := wire(source.job);
    undefine source.job;
    release();
    start_fetch();
    multicast(REPAIR, p, 0, false, fate);
  end;

  -- the tail timer also runs while the root reports a partial tree
  rule "source tail timer expires"
    (source.cumack != source.next | source.partial)
    & (source.next = source.producer | !window_open())
    & quiet()
    & affordable(fate)
  ==>
  begin
    cover "tail probe with the window closed" source.next < source.producer;
    cover "tail probe for a partial tree" source.cumack = source.next;
    multicast(SYNC, wire(source.next), 0, false, fate);
  end;

  -- CONFIRMs go out at the next frame boundary, ahead of data
  rule "NACK reaches the source"
    nack[SOURCE_LINK].full & affordable(fate)
  ==>
  var
    n: nack_t;
    live: bits_t;
    gone: bits_t;
  begin
    n := nack[SOURCE_LINK];
    clear_nack(SOURCE_LINK);
    live := 0;
    gone := 0;
    source_nack(n.base, n.bits, live, gone);
    if live != 0 then
      multicast(CONFIRM, n.base, live, false, fate);
    end;
    if gone != 0 & live != 0 then
      multicast(CONFIRM, n.base, gone, true, DELIVERED);
    elsif gone != 0 then
      multicast(CONFIRM, n.base, gone, true, fate);
    end;
  end;
end;

rule "faults end"
  faults < FAULT_BUDGET | dups < DUP_BUDGET
==>
begin
  faults := FAULT_BUDGET;
  dups := DUP_BUDGET;
  resets := RESET_LIMIT;
  stalls := STALL_LIMIT;
end;

rule "source holdoff ends"
  source_holding() & quiet()
==>
begin
  for i: segment_t do
    source.held[i] := false;
  end;
end;

rule "aggregator holdoffs end"
  filter_holding() & quiet()
==>
begin
  for a: aggregator_t do
    for p: psn_t do
      aggregator[a].held[p] := false;
    end;
  end;
end;

-- NETWORK RULES
ruleset l: link_t do
  rule "ACK reaches parent"
    !isundefined(ack[l].psn)
  ==>
  var
    a: ack_t;
  begin
    a := ack[l];
    clear_ack(l);
    if l = SOURCE_LINK then
      source_ack(a.psn, a.partial);
    else
      child_ack(ROOT, MID_INPUT, a.psn, a.partial);
    end;
  end;

  rule "ACK to parent lost"
    !isundefined(ack[l].psn) & faults < FAULT_BUDGET
  ==>
  begin
    clear_ack(l);
    count_fault();
  end;

  rule "ACK to parent duplicated"
    !isundefined(ack[l].psn) & dups < DUP_BUDGET
  ==>
  var
    a: ack_t;
  begin
    a := ack[l];
    dups := dups + 1;
    if l = SOURCE_LINK then
      source_ack(a.psn, a.partial);
    else
      child_ack(ROOT, MID_INPUT, a.psn, a.partial);
    end;
  end;

  rule "NACK to parent lost"
    nack[l].full & faults < FAULT_BUDGET
  ==>
  begin
    clear_nack(l);
    count_fault();
  end;
end;

rule "NACK reaches the root"
  nack[MID_LINK].full & (node_down(ROOT) | !nack[SOURCE_LINK].full)
==>
var
  n: nack_t;
begin
  n := nack[MID_LINK];
  clear_nack(MID_LINK);
  child_nack(ROOT, n.base, n.bits);
end;

-- NODE RULES
ruleset t: tracker_t do
  rule "software stalls"
    t = SLOW_NODE & stalls < STALL_LIMIT & faults < FAULT_BUDGET & tracker[t].mode = RUN
  ==>
  begin
    tracker[t].stalled := true;
    stalls := stalls + 1;
    count_fault();
  end;

  rule "software catches up"
    tracker[t].mode = RUN & tracker[t].stalled
  ==>
  begin
    tracker[t].stalled := false;
    tracker[t].consumer := tracker[t].base;
    send_ack(t, false, false);
  end;

  rule "node reset"
    resets < RESET_LIMIT & faults < FAULT_BUDGET & tracker[t].mode != DOWN
  ==>
  begin
    undefine tracker[t];
    tracker[t].mode := DOWN;
    for i: segment_t do
      completed[t][i] := false;
    end;
    undefine joined[t];
    if !is_leaf(t) then
      restart_aggregator(home(t));
    end;
    resets := resets + 1;
    count_fault();
  end;

  rule "node leaves reset"
    tracker[t].mode = DOWN
  ==>
  begin
    tracker[t].mode := JOIN;
  end;

  -- the retry delay is longer than two holdoffs and a round trip, the first delay may be short
  ruleset k: block_t; lose: boolean do
    rule "NACK timer expires"
      tracker[t].mode = RUN & tracker[t].range[k] != IDLE
      & !nack[upstream(home(t))].full
      & (tracker[t].range[k] = ARMED | quiet() & !source_holding() & !filter_holding())
      & (!lose | is_leaf(t) & faults < FAULT_BUDGET)
    ==>
    var
      b: psn_t;
      bits: bits_t;
    begin
      b := window_block(t, k);
      bits := block_missing(t, b);
      if bits = 0 then
        tracker[t].range[k] := IDLE;
      elsif lose then
        tracker[t].range[k] := WAIT;
        count_fault();
      else
        tracker[t].range[k] := WAIT;
        child_nack(home(t), b, bits);
      end;
    end;
  end;
end;

-- AGGREGATOR RULES
ruleset a: aggregator_t; i: input_t do
  rule "aggregator drops a silent input"
    configured(a, i) & !node_down(a) & aggregator[a].child[i].alive & silent(a, i) & quiet()
  ==>
  begin
    aggregator[a].child[i].alive := false;
    aggregator[a].child[i].known := false;
    undefine aggregator[a].child[i].ack;
    undefine aggregator[a].child[i].partial;
    open_gate(a);
    report(a, false);
  end;
end;

-- PROPERTIES
invariant "nothing released before every counted node holds it"
  forall t: tracker_t do
    counted(t) -> forall i: segment_t do i >= joined[t] & i < source.cumack -> completed[t][i] end
  end;

invariant "source window holds"
  source.next - (source.cumack - wire(source.cumack) % BLOCK) <= WINDOW
  & source.cumack <= source.next
  & source.next <= source.producer;

-- from every state, once no fault is left, every node completes every PSN it owes
liveness "every node completes every PSN"
  faults = FAULT_BUDGET & dups = DUP_BUDGET & finished();
