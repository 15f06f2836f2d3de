-- =============================================================================
-- wz_cache_lifecycle.m : Depth cache tile lifecycle as messages
-- =============================================================================

-- Sizes
const
  NUM_ITEMS   : 2;  -- stream items (packets and events) in one workload
  NUM_PACKETS : 2;
  NUM_CLEARS  : 0;
  NUM_COMMITS : 0;
  NUM_ERRORS  : 0;  -- fill errors, rejected blocks, write-back errors
  START_TILES : 1;  -- start states: 0 empty caches, 1 also one resident tile
  LOW_VALUE   : 0;  -- lowest depth a packet writes, 1 leaves only depth 1
  NUM_TAGS    : 2;  -- depth tag entries
  UNIT_TILES  : 1;  -- data units, counted in tile footprints
  NUM_MISS    : 1;  -- miss tracker entries
  SEQ_SPACE   : 2;  -- writer sequence numbers
  PATH_DEPTH  : 1;  -- descriptors between the HiZ update and the tag stage

type
  Tile        : scalarset(2);
  TagId       : scalarset(NUM_TAGS);
  Quad        : scalarset(2);
  Depth       : 0..1;
  Seq         : 0..SEQ_SPACE - 1;
  PacketId    : 0..NUM_PACKETS - 1;
  PacketCount : 0..NUM_PACKETS;
  ItemCount   : 0..NUM_ITEMS;

  TileData : array [Quad] of Depth;
  Coverage    : array [Quad] of boolean;

  Range : record
    lo : Depth;
    hi : Depth;
  end;

  PacketStage : enum { P_UNSENT, P_HIZ_QUEUE, P_TAG_QUEUE, P_HIT_QUEUE, P_MISS_QUEUE,
                       P_AT_SHADER, P_RETURNED, P_COMPLETE, P_RETIRED };

  Packet : record
    stage      : PacketStage;
    tile       : Tile;
    late       : boolean;  -- shader depth, written at retirement
    mask       : Coverage;
    value      : Depth;
    seq        : Seq;      -- writer number from the HiZ
    hiz_poison : boolean;  -- descriptor poisoned flag
    expect     : TileData; -- tile contents this packet must read
  end;

  LineState : enum { L_INVALID, L_VALID, L_EVICTING };

  HizEntry : record
    state  : LineState;
    range  : Range;
    poison : boolean;
    seq    : Seq;
    dirty  : boolean;
  end;

  HizRecord : record
    range  : Range;
    poison : boolean;
  end;

  StateEntry : record
    state   : LineState;
    cleared : boolean;
    dirty   : boolean;
  end;

  TagState : enum { T_FREE, T_FILLING, T_FILLED, T_RESIDENT, T_EVICTING, T_EVICT_STATE };
  Fault    : enum { F_FILL, F_BLOCK, F_WRITE };

  Tag : record
    state       : TagState;
    tile        : Tile;
    data        : TileData;
    dirty       : boolean;
    from_memory : boolean;
    poisoned    : boolean;
    pins        : PacketCount;
    refseq      : Seq;
    rewritten   : Coverage;
    run         : Range;
    hiz_ack     : boolean;
    state_ack   : boolean;
    cause       : Fault;    -- check only
  end;

  Request : enum { R_NONE, R_READ, R_WRITE, R_EXPAND };  -- line fills use no request

  Report : record
    valid : boolean;
    range : Range;
    seq   : Seq;
  end;

  ClearStep  : enum { CL_IDLE, CL_WAIT, CL_QUIET, CL_EXPAND, CL_DROP, CL_HIZ, CL_STATE };
  ExpandStep : enum { X_NONE, X_READ, X_HIZ, X_WRITE, X_STATE };
  CommitStep : enum { CM_IDLE, CM_WAIT, CM_DEPTH, CM_HIZ, CM_STATE };

var
  -- stream
  items_left   : ItemCount;
  sent         : PacketCount;
  clears_left  : 0..NUM_CLEARS;
  commits_left : 0..NUM_COMMITS;
  errors_left  : 0..NUM_ERRORS;
  packet       : array [PacketId] of Packet;

  -- memory
  mem_depth : array [Tile] of TileData;
  mem_hiz   : array [Tile] of HizRecord;
  mem_state : array [Tile] of boolean;  -- true when cleared

  -- requests in flight, one per tile and array
  depth_request : array [Tile] of Request;
  depth_wdata   : array [Tile] of TileData;
  hiz_request   : array [Tile] of Request;
  hiz_wdata     : array [Tile] of HizRecord;
  state_request : array [Tile] of Request;
  state_wdata   : array [Tile] of boolean;

  -- HiZ and tile table
  hiz         : array [Tile] of HizEntry;
  tstate      : array [Tile] of StateEntry;
  last_seq    : Seq;
  clear_value : Depth;
  report      : array [Tile] of Report;
  poison_hiz  : array [Tile] of boolean;
  poison_tt   : array [Tile] of boolean;
  hiz_passed  : PacketCount;              -- descriptors past the HiZ update
  ack_after   : array [Tile] of PacketCount; -- poison marker in the stream

  -- depth cache
  tag        : array [TagId] of Tag;
  free_units : 0..UNIT_TILES;
  free_miss  : 0..NUM_MISS;

  -- events
  clear_step  : ClearStep;
  clear_rect  : array [Tile] of boolean;
  clear_new   : Depth;
  expand      : array [Tile] of ExpandStep;
  commit_step : CommitStep;

  -- reference contents after every packet that passed the HiZ
  ref          : array [Tile] of TileData;
  ref_poisoned : array [Tile] of boolean;

-- =============================================================================
-- Ranges and data
-- =============================================================================

function data_range(d : TileData) : Range;
var r : Range;
begin
  r.lo := 1;
  r.hi := 0;
  for q : Quad do
    if d[q] < r.lo then r.lo := d[q]; endif;
    if d[q] > r.hi then r.hi := d[q]; endif;
  endfor;
  return r;
end;

function point(v : Depth) : Range;
var r : Range;
begin
  r.lo := v;
  r.hi := v;
  return r;
end;

function widen(r : Range; v : Depth) : Range;
var w : Range;
begin
  w := r;
  if v < w.lo then w.lo := v; endif;
  if v > w.hi then w.hi := v; endif;
  return w;
end;

function contains(r : Range; d : TileData) : boolean;
begin
  for q : Quad do
    if d[q] < r.lo | d[q] > r.hi then
      return false;
    endif;
  endfor;
  return true;
end;

function fill_value(v : Depth) : TileData;
var d : TileData;
begin
  for q : Quad do
    d[q] := v;
  endfor;
  return d;
end;

function apply(d : TileData; c : Coverage; v : Depth) : TileData;
var n : TileData;
begin
  n := d;
  for q : Quad do
    if c[q] then n[q] := v; endif;
  endfor;
  return n;
end;

function full(c : Coverage) : boolean;
begin
  for q : Quad do
    if !c[q] then return false; endif;
  endfor;
  return true;
end;

-- =============================================================================
-- Lookups
-- =============================================================================

function has_tag(t : Tile) : boolean;
begin
  for g : TagId do
    if tag[g].state != T_FREE then
      if tag[g].tile = t then return true; endif;
    endif;
  endfor;
  return false;
end;

function tag_of(t : Tile) : TagId;
begin
  for g : TagId do
    if tag[g].state != T_FREE then
      if tag[g].tile = t then return g; endif;
    endif;
  endfor;
  error "no tag entry for tile";
end;

function has_free_tag() : boolean;
begin
  for g : TagId do
    if tag[g].state = T_FREE then return true; endif;
  endfor;
  return false;
end;

function live(p : PacketId) : boolean;
begin
  return packet[p].stage != P_UNSENT & packet[p].stage != P_RETIRED;
end;

function tagged(p : PacketId) : boolean;
begin
  return packet[p].stage = P_HIT_QUEUE | packet[p].stage = P_MISS_QUEUE
       | packet[p].stage = P_AT_SHADER | packet[p].stage = P_RETURNED
       | packet[p].stage = P_COMPLETE;
end;

-- Queues are in order, so the head is the lowest id in its stage
function head_of(p : PacketId) : boolean;
begin
  for older : PacketId do
    if older < p & packet[older].stage = packet[p].stage then
      return false;
    endif;
  endfor;
  return true;
end;

-- Oldest tagged packet of the order ring
function ring_head(p : PacketId) : boolean;
begin
  if !tagged(p) then return false; endif;
  for older : PacketId do
    if older < p & tagged(older) then return false; endif;
  endfor;
  return true;
end;

function miss_queued(t : Tile) : boolean;
begin
  for p : PacketId do
    if packet[p].stage = P_MISS_QUEUE then
      if packet[p].tile = t then return true; endif;
    endif;
  endfor;
  return false;
end;

function packets_live() : boolean;
begin
  for p : PacketId do
    if live(p) then return true; endif;
  endfor;
  return false;
end;

-- Packets that passed the HiZ and have not retired
function tile_in_flight(t : Tile) : boolean;
begin
  for p : PacketId do
    if live(p) & packet[p].stage != P_HIZ_QUEUE then
      if packet[p].tile = t then return true; endif;
    endif;
  endfor;
  return false;
end;

function pins_expected(t : Tile) : PacketCount;
var n : PacketCount;
begin
  n := 0;
  for p : PacketId do
    if live(p) then
      if packet[p].tile = t then
        if packet[p].stage = P_HIT_QUEUE | packet[p].stage = P_MISS_QUEUE
           | (packet[p].late & (packet[p].stage = P_AT_SHADER | packet[p].stage = P_RETURNED)) then
          n := n + 1;
        endif;
      endif;
    endif;
  endfor;
  return n;
end;

-- An older shader-depth packet of the tile has not made its late update
function late_hazard(p : PacketId) : boolean;
begin
  for older : PacketId do
    if older < p & live(older) then
      if packet[older].tile = packet[p].tile & packet[older].late then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

function path_count() : PacketCount;
var n : PacketCount;
begin
  n := 0;
  for p : PacketId do
    if packet[p].stage = P_TAG_QUEUE then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function clear_busy() : boolean;
begin
  return clear_step != CL_IDLE & clear_step != CL_WAIT;
end;

function event_active() : boolean;
begin
  return clear_step != CL_IDLE | commit_step != CM_IDLE;
end;

-- Tile contents as a reader of the surface would see them
function state_view(t : Tile) : boolean;
begin
  if tstate[t].state = L_VALID then
    return tstate[t].cleared;
  elsif tstate[t].state = L_EVICTING then
    return state_wdata[t];
  endif;
  return mem_state[t];
end;

-- =============================================================================
-- Requests that hold a line
-- =============================================================================

function hiz_wanted(t : Tile) : boolean;
begin
  if poison_hiz[t] | expand[t] = X_HIZ then
    return true;
  endif;
  for p : PacketId do
    if packet[p].stage = P_HIZ_QUEUE then
      if packet[p].tile = t then return true; endif;
    endif;
  endfor;
  return false;
end;

function tag_stage_miss(t : Tile) : boolean;
begin
  for p : PacketId do
    if packet[p].stage = P_TAG_QUEUE & head_of(p) then
      if packet[p].tile = t & !has_tag(t) then return true; endif;
    endif;
  endfor;
  return false;
end;

function state_wanted(t : Tile) : boolean;
begin
  if poison_tt[t] | (hiz[t].state = L_INVALID & hiz_wanted(t))
     | tag_stage_miss(t)
     | expand[t] = X_READ | expand[t] = X_STATE
     | (clear_step = CL_STATE & clear_rect[t]) then
    return true;
  endif;
  if has_tag(t) then
    if tag[tag_of(t)].state = T_EVICT_STATE then return true; endif;
  endif;
  return false;
end;

-- =============================================================================
-- Sequence numbers
-- =============================================================================

function seq_age(s : Seq) : Seq;
begin
  return (last_seq + SEQ_SPACE - s) % SEQ_SPACE;
end;

-- The reference number is dropped once half the sequence space has passed
procedure age_tags();
begin
  for g : TagId do
    if tag[g].state != T_FREE then
      if !isundefined(tag[g].refseq) then
        if seq_age(tag[g].refseq) >= SEQ_SPACE / 2 then
          undefine tag[g].refseq;
        endif;
      endif;
    endif;
  endfor;
end;

-- =============================================================================
-- Poisoning
-- =============================================================================

procedure poison_tag(g : TagId; cause : Fault);
var t : Tile;
begin
  t := tag[g].tile;
  if tag[g].state = T_FILLING | tag[g].state = T_FILLED then
    free_miss := free_miss + 1;
    free_units := free_units + 1;
  endif;
  tag[g].state := T_RESIDENT;
  tag[g].poisoned := true;
  tag[g].cause := cause;
  undefine tag[g].data;
  tag[g].dirty := false;
  undefine tag[g].from_memory;
  undefine tag[g].refseq;
  undefine tag[g].rewritten;
  undefine tag[g].run;
  tag[g].hiz_ack := false;
  tag[g].state_ack := false;
  poison_tt[t] := true;
  ref_poisoned[t] := true;
  errors_left := errors_left - 1;
end;

procedure free_tag(g : TagId);
begin
  undefine tag[g];
  tag[g].state := T_FREE;
end;

-- =============================================================================
-- Start
-- =============================================================================

-- The surface starts fast-cleared to depth 0, with either empty caches or
-- one tile resident and clean in every cache
procedure reset_all(resident : boolean);
var first : boolean;
begin
  items_left := NUM_ITEMS;
  sent := 0;
  clears_left := NUM_CLEARS;
  commits_left := NUM_COMMITS;
  errors_left := NUM_ERRORS;
  for p : PacketId do
    undefine packet[p];
    packet[p].stage := P_UNSENT;
  endfor;
  for t : Tile do
    mem_depth[t] := fill_value(0);
    mem_hiz[t].range := point(0);
    mem_hiz[t].poison := false;
    mem_state[t] := true;
    depth_request[t] := R_NONE;
    undefine depth_wdata[t];
    hiz_request[t] := R_NONE;
    undefine hiz_wdata[t];
    state_request[t] := R_NONE;
    undefine state_wdata[t];
    undefine hiz[t];
    hiz[t].state := L_INVALID;
    undefine tstate[t];
    tstate[t].state := L_INVALID;
    undefine report[t];
    report[t].valid := false;
    poison_hiz[t] := false;
    poison_tt[t] := false;
    undefine ack_after[t];
    expand[t] := X_NONE;
    undefine clear_rect[t];
    ref[t] := fill_value(0);
    ref_poisoned[t] := false;
  endfor;
  last_seq := 0;
  hiz_passed := 0;
  clear_value := 0;
  for g : TagId do
    free_tag(g);
  endfor;
  free_units := UNIT_TILES;
  free_miss := NUM_MISS;
  clear_step := CL_IDLE;
  undefine clear_new;
  commit_step := CM_IDLE;

  if resident then
    first := true;
    for t : Tile do
      if first then
        first := false;
        hiz[t].state := L_VALID;
        hiz[t].range := point(0);
        hiz[t].poison := false;
        hiz[t].dirty := false;
        tstate[t].state := L_VALID;
        tstate[t].cleared := true;
        tstate[t].dirty := false;
        for g : TagId do
          if tag[g].state = T_FREE & free_units = UNIT_TILES then
            tag[g].state := T_RESIDENT;
            tag[g].tile := t;
            tag[g].data := fill_value(0);
            tag[g].dirty := false;
            tag[g].poisoned := false;
            tag[g].pins := 0;
            for x : Quad do
              tag[g].rewritten[x] := false;
            endfor;
            free_units := free_units - 1;
          endif;
        endfor;
      endif;
    endfor;
  endif;
end;

ruleset resident : 0..START_TILES do
startstate "reset"
begin
  reset_all(resident = 1);
end;
endruleset;

-- =============================================================================
-- Rasterizer stream
-- =============================================================================

ruleset t : Tile; q : Quad; whole : boolean; late : boolean; v : Depth do
rule "rasterizer: tile packet"
  items_left > 0 & sent < NUM_PACKETS & !event_active() & v >= LOW_VALUE
==>
begin
  packet[sent].stage := P_HIZ_QUEUE;
  packet[sent].tile := t;
  packet[sent].late := late;
  for x : Quad do
    packet[sent].mask[x] := whole | x = q;
  endfor;
  packet[sent].value := v;
  undefine packet[sent].seq;
  undefine packet[sent].hiz_poison;
  undefine packet[sent].expect;
  sent := sent + 1;
  items_left := items_left - 1;
end;
endruleset;

ruleset r0 : boolean; r1 : boolean; v : Depth do
rule "rasterizer: fast clear"
  items_left > 0 & clears_left > 0 & !event_active() & (r0 | r1)
==>
var first : boolean;
begin
  -- the rectangle is a subset of the two tiles
  first := true;
  for t : Tile do
    if first then
      clear_rect[t] := r0;
      first := false;
    else
      clear_rect[t] := r1;
    endif;
  endfor;
  clear_new := v;
  clear_step := CL_WAIT;
  clears_left := clears_left - 1;
  items_left := items_left - 1;
end;
endruleset;

rule "rasterizer: surface commit"
  items_left > 0 & commits_left > 0 & !event_active()
==>
begin
  commit_step := CM_WAIT;
  commits_left := commits_left - 1;
  items_left := items_left - 1;
end;

-- =============================================================================
-- HiZ unit
-- =============================================================================

ruleset t : Tile do
-- A line fill is one step, because the record can change only by the
-- line's own write-back, which has completed before the line is invalid.
-- A cleared tile installs the union of the record and the clear value, and
-- the line is dirty when that differs from memory.
rule "hiz: fill"
  hiz[t].state = L_INVALID & hiz_wanted(t) & tstate[t].state = L_VALID
==>
begin
  assert hiz_request[t] = R_NONE "HiZ fill while a request is outstanding";
  if tstate[t].cleared then
    if mem_hiz[t].poison then
      hiz[t].range := point(clear_value);
    else
      hiz[t].range := widen(mem_hiz[t].range, clear_value);
    endif;
    hiz[t].poison := false;
    hiz[t].dirty := mem_hiz[t].poison | hiz[t].range != mem_hiz[t].range;
  else
    hiz[t].poison := mem_hiz[t].poison;
    if mem_hiz[t].poison then
      undefine hiz[t].range;
    else
      hiz[t].range := mem_hiz[t].range;
    endif;
    hiz[t].dirty := false;
  endif;
  undefine hiz[t].seq;
  hiz[t].state := L_VALID;
end;

rule "hiz: evict"
  hiz[t].state = L_VALID & !hiz_wanted(t)
==>
begin
  if hiz[t].dirty then
    assert hiz_request[t] = R_NONE "second HiZ request to one tile";
    hiz_wdata[t].poison := hiz[t].poison;
    if hiz[t].poison then
      undefine hiz_wdata[t].range;
    else
      hiz_wdata[t].range := hiz[t].range;
    endif;
    undefine hiz[t];
    hiz[t].state := L_EVICTING;
    hiz_request[t] := R_WRITE;
  else
    undefine hiz[t];
    hiz[t].state := L_INVALID;
  endif;
end;

rule "memory: hiz write"
  hiz_request[t] = R_WRITE
==>
begin
  assert hiz[t].state = L_EVICTING "HiZ write response for a line that is not evicting";
  mem_hiz[t] := hiz_wdata[t];
  undefine hiz_wdata[t];
  hiz[t].state := L_INVALID;
  hiz_request[t] := R_NONE;
end;

-- A report is applied only if no writer passed since the newest packet it
-- includes. A report for a line that is not resident is dropped.
rule "hiz: range report"
  report[t].valid
==>
begin
  if hiz[t].state = L_VALID then
    if !hiz[t].poison & !isundefined(hiz[t].seq) then
      if hiz[t].seq = report[t].seq then
        if hiz[t].range != report[t].range then
          hiz[t].range := report[t].range;
          hiz[t].dirty := true;
        endif;
      endif;
    endif;
  endif;
  undefine report[t];
  report[t].valid := false;
end;

-- The acknowledge is a marker in the descriptor stream, behind every
-- descriptor that passed the HiZ before the poison code was written.
rule "hiz: poison"
  poison_hiz[t] & hiz[t].state = L_VALID
==>
begin
  hiz[t].poison := true;
  undefine hiz[t].range;
  undefine hiz[t].seq;
  hiz[t].dirty := true;
  poison_hiz[t] := false;
  ack_after[t] := hiz_passed;
end;

rule "depth: poison marker reaches the tag stage"
  !isundefined(ack_after[t])
  & forall p : PacketId do (p < ack_after[t] -> packet[p].stage != P_TAG_QUEUE) endforall
==>
var g : TagId;
begin
  assert has_tag(t) "HiZ poison acknowledge for a tile with no tag entry";
  g := tag_of(t);
  assert tag[g].poisoned & !tag[g].hiz_ack "HiZ poison acknowledge not expected";
  tag[g].hiz_ack := true;
  undefine ack_after[t];
end;
endruleset;

-- Test and update at the head of the HiZ queue. Reports and poison updates
-- go first, so that a report is never older than one writer. The path to the
-- tag stage holds PATH_DEPTH descriptors, and half the sequence space must
-- exceed it, or a number can wrap before its tag stage ages it.
ruleset p : PacketId do
rule "hiz: test and update"
  packet[p].stage = P_HIZ_QUEUE & head_of(p) & path_count() < PATH_DEPTH
  & hiz[packet[p].tile].state = L_VALID
  & !poison_hiz[packet[p].tile]
  & forall t : Tile do !report[t].valid endforall
==>
var
  t : Tile;
  r : Range;
begin
  t := packet[p].tile;
  packet[p].hiz_poison := hiz[t].poison;
  if !hiz[t].poison then
    if packet[p].late then
      r.lo := 0;
      r.hi := 1;
    elsif full(packet[p].mask) then
      r := point(packet[p].value);
    else
      r := widen(hiz[t].range, packet[p].value);
    endif;
    if r != hiz[t].range then
      hiz[t].range := r;
      hiz[t].dirty := true;
    endif;
  endif;

  -- writer number
  last_seq := (last_seq + 1) % SEQ_SPACE;
  hiz[t].seq := last_seq;
  packet[p].seq := last_seq;
  age_tags();

  packet[p].expect := ref[t];
  ref[t] := apply(ref[t], packet[p].mask, packet[p].value);
  packet[p].stage := P_TAG_QUEUE;
  hiz_passed := hiz_passed + 1;
end;
endruleset;

-- =============================================================================
-- Tile table
-- =============================================================================

ruleset t : Tile do
rule "tile table: fill"
  tstate[t].state = L_INVALID & state_wanted(t)
==>
begin
  assert state_request[t] = R_NONE "tile-state fill while a request is outstanding";
  tstate[t].cleared := mem_state[t];
  tstate[t].dirty := false;
  tstate[t].state := L_VALID;
end;

rule "tile table: evict"
  tstate[t].state = L_VALID & !state_wanted(t)
==>
begin
  if tstate[t].dirty then
    assert state_request[t] = R_NONE "second tile-state request to one tile";
    state_wdata[t] := tstate[t].cleared;
    undefine tstate[t];
    tstate[t].state := L_EVICTING;
    state_request[t] := R_WRITE;
  else
    undefine tstate[t];
    tstate[t].state := L_INVALID;
  endif;
end;

rule "memory: tile-state write"
  state_request[t] = R_WRITE
==>
begin
  assert tstate[t].state = L_EVICTING "tile-state write response for a line that is not evicting";
  mem_state[t] := state_wdata[t];
  undefine state_wdata[t];
  tstate[t].state := L_INVALID;
  state_request[t] := R_NONE;
end;

-- The tile leaves the cleared state before the HiZ gets the poison code,
-- because a HiZ fill of a cleared tile ignores a poison code in the record.
rule "tile table: poison"
  poison_tt[t] & tstate[t].state = L_VALID
==>
var g : TagId;
begin
  tstate[t].cleared := false;
  tstate[t].dirty := true;
  poison_tt[t] := false;
  poison_hiz[t] := true;
  g := tag_of(t);
  assert tag[g].poisoned & !tag[g].state_ack "tile-state poison acknowledge not expected";
  tag[g].state_ack := true;
end;
endruleset;

-- =============================================================================
-- Depth cache tag stage
-- =============================================================================

-- Units, the tag entry and the miss entry are reserved here, in packet order
ruleset p : PacketId do
rule "depth: tag stage"
  packet[p].stage = P_TAG_QUEUE & head_of(p)
  & (has_tag(packet[p].tile)
     -> (tag[tag_of(packet[p].tile)].state != T_EVICTING
         & tag[tag_of(packet[p].tile)].state != T_EVICT_STATE))
  & (!has_tag(packet[p].tile)
     -> (has_free_tag() & free_units >= 1 & free_miss >= 1
         & tstate[packet[p].tile].state = L_VALID))
==>
var
  t : Tile;
  g : TagId;
  found : boolean;
begin
  t := packet[p].tile;
  if has_tag(t) then
    g := tag_of(t);
    if tag[g].state = T_RESIDENT & !miss_queued(t) then
      packet[p].stage := P_HIT_QUEUE;
    else
      packet[p].stage := P_MISS_QUEUE;
    endif;
    tag[g].pins := tag[g].pins + 1;
  else
    found := false;
    for x : TagId do
      if !found & tag[x].state = T_FREE then
        g := x;
        found := true;
      endif;
    endfor;
    free_units := free_units - 1;
    free_miss := free_miss - 1;
    tag[g].tile := t;
    tag[g].dirty := false;
    tag[g].poisoned := false;
    tag[g].pins := 1;
    for x : Quad do
      tag[g].rewritten[x] := false;
    endfor;
    undefine tag[g].run;
    undefine tag[g].hiz_ack;
    undefine tag[g].state_ack;
    if tstate[t].cleared then
      -- a cleared tile is filled from the clear value, no memory read
      tag[g].data := fill_value(clear_value);
      tag[g].from_memory := false;
      tag[g].state := T_FILLED;
    else
      assert depth_request[t] = R_NONE "depth read while a request is outstanding";
      undefine tag[g].data;
      tag[g].from_memory := true;
      tag[g].state := T_FILLING;
      depth_request[t] := R_READ;
    endif;
    packet[p].stage := P_MISS_QUEUE;
  endif;

  -- newest packet that reached the tile
  if !tag[g].poisoned then
    if seq_age(packet[p].seq) < SEQ_SPACE / 2 then
      tag[g].refseq := packet[p].seq;
    else
      undefine tag[g].refseq;
    endif;
  endif;
end;
endruleset;

-- =============================================================================
-- Depth cache fills, decode, eviction
-- =============================================================================

ruleset t : Tile; fault : boolean do
rule "memory: depth read"
  depth_request[t] = R_READ & (!fault | errors_left > 0)
==>
var g : TagId;
begin
  assert has_tag(t) "depth read data for a tile with no tag entry";
  g := tag_of(t);
  assert tag[g].state = T_FILLING "depth read data for a tile that is not filling";
  depth_request[t] := R_NONE;
  if fault then
    poison_tag(g, F_FILL);
  else
    tag[g].data := mem_depth[t];
    tag[g].state := T_FILLED;
  endif;
end;

rule "memory: depth write"
  (depth_request[t] = R_WRITE | depth_request[t] = R_EXPAND)
  & (!fault | (errors_left > 0 & depth_request[t] = R_WRITE))
==>
var g : TagId;
begin
  if depth_request[t] = R_EXPAND then
    assert expand[t] = X_WRITE "expansion write response not expected";
    mem_depth[t] := depth_wdata[t];
    expand[t] := X_STATE;
  else
    assert has_tag(t) "depth write response for a tile with no tag entry";
    g := tag_of(t);
    assert tag[g].state = T_EVICTING "depth write response for a tile that is not evicting";
    if fault then
      -- the memory image is lost, so the entry stays as a poisoned tile
      tag[g].pins := 0;
      poison_tag(g, F_WRITE);
    else
      mem_depth[t] := depth_wdata[t];
      tag[g].state := T_EVICT_STATE;
    endif;
  endif;
  undefine depth_wdata[t];
  depth_request[t] := R_NONE;
end;
endruleset;

ruleset g : TagId; reject : boolean do
rule "depth: decode"
  tag[g].state = T_FILLED & (!reject | (errors_left > 0 & tag[g].from_memory))
==>
begin
  if reject then
    poison_tag(g, F_BLOCK);
  else
    free_miss := free_miss + 1;
    undefine tag[g].from_memory;
    tag[g].state := T_RESIDENT;
  endif;
end;
endruleset;

ruleset g : TagId do
-- Victim choice is free among unpinned resident tiles, and also stands for
-- capacity pressure from tiles outside the model.
rule "depth: evict"
  tag[g].state = T_RESIDENT & !tag[g].poisoned & tag[g].pins = 0
  & !clear_busy()
  & (tag[g].dirty -> (!report[tag[g].tile].valid & depth_request[tag[g].tile] = R_NONE))
==>
var t : Tile;
begin
  t := tag[g].tile;
  free_units := free_units + 1;
  if tag[g].dirty then
    -- exact range from the encoder pass
    if !isundefined(tag[g].refseq) then
      report[t].valid := true;
      report[t].range := data_range(tag[g].data);
      report[t].seq := tag[g].refseq;
    endif;
    depth_wdata[t] := tag[g].data;
    depth_request[t] := R_WRITE;
    undefine tag[g].data;
    undefine tag[g].dirty;
    undefine tag[g].refseq;
    undefine tag[g].rewritten;
    undefine tag[g].run;
    undefine tag[g].pins;
    undefine tag[g].poisoned;
    tag[g].state := T_EVICTING;
  else
    free_tag(g);
  endif;
end;

-- The tile state is written before the entry is freed, so a re-fill reads it
rule "depth: evicted tile state"
  tag[g].state = T_EVICT_STATE & tstate[tag[g].tile].state = L_VALID
==>
begin
  tstate[tag[g].tile].cleared := false;
  tstate[tag[g].tile].dirty := true;
  free_tag(g);
end;

rule "depth: drop poisoned tile"
  tag[g].state = T_RESIDENT & tag[g].poisoned & tag[g].pins = 0
  & tag[g].hiz_ack & tag[g].state_ack
==>
begin
  free_tag(g);
end;

-- Running range once every quad has been rewritten since the last report
rule "depth: range report"
  tag[g].state = T_RESIDENT & !tag[g].poisoned & tag[g].pins = 0
  & !isundefined(tag[g].refseq) & !report[tag[g].tile].valid
  & forall x : Quad do tag[g].rewritten[x] endforall
==>
begin
  report[tag[g].tile].valid := true;
  report[tag[g].tile].range := tag[g].run;
  report[tag[g].tile].seq := tag[g].refseq;
  for x : Quad do
    tag[g].rewritten[x] := false;
  endfor;
  undefine tag[g].run;
end;
endruleset;

-- =============================================================================
-- Data stage, shader and retirement
-- =============================================================================

procedure update_tile(p : PacketId; g : TagId);
var t : Tile;
begin
  t := packet[p].tile;
  if packet[p].hiz_poison | tag[g].poisoned then
    return;
  endif;
  assert !ref_poisoned[t] "quad on a poisoned tile without the poisoned flag";
  assert tag[g].data = packet[p].expect "stale tile data read";
  tag[g].data := apply(tag[g].data, packet[p].mask, packet[p].value);
  tag[g].dirty := true;
  if exists x : Quad do tag[g].rewritten[x] endexists then
    tag[g].run := widen(tag[g].run, packet[p].value);
  else
    tag[g].run := point(packet[p].value);
  endif;
  for x : Quad do
    if packet[p].mask[x] then
      tag[g].rewritten[x] := true;
    endif;
  endfor;
end;

ruleset p : PacketId do
-- A quad that reads the buffer waits for older late updates of its tile.
-- The wait holds only its own queue.
rule "depth: data stage"
  (packet[p].stage = P_HIT_QUEUE | packet[p].stage = P_MISS_QUEUE) & head_of(p)
  & has_tag(packet[p].tile)
  & tag[tag_of(packet[p].tile)].state = T_RESIDENT
  & (packet[p].late | !late_hazard(p))
==>
var g : TagId;
begin
  g := tag_of(packet[p].tile);
  if packet[p].late then
    packet[p].stage := P_AT_SHADER;
  else
    update_tile(p, g);
    tag[g].pins := tag[g].pins - 1;
    packet[p].stage := P_COMPLETE;
  endif;
end;

rule "shader: return"
  packet[p].stage = P_AT_SHADER
==>
begin
  packet[p].stage := P_RETURNED;
end;

rule "retire"
  ring_head(p) & (packet[p].stage = P_COMPLETE | packet[p].stage = P_RETURNED)
==>
var g : TagId;
begin
  if packet[p].stage = P_RETURNED then
    assert has_tag(packet[p].tile) "late update on a tile with no tag entry";
    g := tag_of(packet[p].tile);
    assert tag[g].state = T_RESIDENT & tag[g].pins > 0 "late update on a tile that is not pinned";
    update_tile(p, g);
    tag[g].pins := tag[g].pins - 1;
  endif;
  undefine packet[p];
  packet[p].stage := P_RETIRED;
end;
endruleset;

-- =============================================================================
-- Fast clear
-- =============================================================================

function clear_quiet() : boolean;
begin
  for t : Tile do
    if hiz[t].state = L_EVICTING | tstate[t].state = L_EVICTING | report[t].valid
       | poison_hiz[t] | poison_tt[t] then
      return false;
    endif;
    if depth_request[t] != R_NONE then
      return false;
    endif;
  endfor;
  for g : TagId do
    if tag[g].state = T_EVICTING | tag[g].state = T_EVICT_STATE then
      return false;
    endif;
    if tag[g].state = T_RESIDENT & tag[g].poisoned then
      if !(tag[g].hiz_ack & tag[g].state_ack) then
        return false;
      endif;
    endif;
  endfor;
  return true;
end;

rule "clear: earlier packets retired"
  clear_step = CL_WAIT & !packets_live()
==>
begin
  clear_step := CL_QUIET;
end;

rule "clear: no eviction or report pending"
  clear_step = CL_QUIET & clear_quiet()
==>
var partial : boolean;
begin
  partial := exists t : Tile do !clear_rect[t] endexists;
  if partial & clear_new != clear_value then
    for t : Tile do
      if !clear_rect[t] then
        expand[t] := X_READ;
      endif;
    endfor;
    clear_step := CL_EXPAND;
  else
    clear_step := CL_DROP;
  endif;
end;

-- Cleared tiles outside the rectangle are written out with the old value
ruleset t : Tile do
rule "clear: expand read state"
  expand[t] = X_READ & tstate[t].state = L_VALID
==>
begin
  if tstate[t].cleared then
    expand[t] := X_HIZ;
  else
    expand[t] := X_NONE;
  endif;
end;

rule "clear: expand hiz"
  expand[t] = X_HIZ & hiz[t].state = L_VALID
==>
var g : TagId;
begin
  if has_tag(t) then
    -- a resident copy is written back as a raw tile by its eviction
    g := tag_of(t);
    assert tag[g].state = T_RESIDENT "expansion of a tile in transit";
    tag[g].dirty := true;
    expand[t] := X_NONE;
  else
    assert depth_request[t] = R_NONE "expansion write while a request is outstanding";
    depth_wdata[t] := fill_value(clear_value);
    depth_request[t] := R_EXPAND;
    expand[t] := X_WRITE;
  endif;
end;

rule "clear: expand tile state"
  expand[t] = X_STATE & tstate[t].state = L_VALID
==>
begin
  tstate[t].cleared := false;
  tstate[t].dirty := true;
  expand[t] := X_NONE;
end;
endruleset;

rule "clear: expansion done"
  clear_step = CL_EXPAND & forall t : Tile do expand[t] = X_NONE endforall
==>
begin
  clear_step := CL_DROP;
end;

rule "clear: drop resident tiles"
  clear_step = CL_DROP
  & forall g : TagId do
      (tag[g].state != T_FREE & clear_rect[tag[g].tile]) -> tag[g].state = T_RESIDENT
    endforall
==>
begin
  for g : TagId do
    if tag[g].state != T_FREE then
      if clear_rect[tag[g].tile] then
        assert tag[g].pins = 0 "clear drops a pinned tile";
        if tag[g].poisoned then
          assert tag[g].hiz_ack & tag[g].state_ack "clear drops a tile with poisoning in flight";
        endif;
        free_units := free_units + (tag[g].poisoned ? 0 : 1);
        free_tag(g);
      endif;
    endif;
  endfor;
  clear_step := CL_HIZ;
end;

rule "clear: rewrite resident hiz"
  clear_step = CL_HIZ
==>
begin
  for t : Tile do
    if clear_rect[t] & hiz[t].state = L_VALID then
      hiz[t].range := point(clear_new);
      hiz[t].poison := false;
      undefine hiz[t].seq;
      hiz[t].dirty := true;
    endif;
  endfor;
  clear_step := CL_STATE;
end;

-- Whole lines are written without a read
rule "clear: write tile states"
  clear_step = CL_STATE
  & forall t : Tile do
      clear_rect[t] -> (tstate[t].state = L_VALID | tstate[t].state = L_INVALID)
    endforall
==>
begin
  for t : Tile do
    if clear_rect[t] then
      tstate[t].state := L_VALID;
      tstate[t].cleared := true;
      tstate[t].dirty := true;
      ref[t] := fill_value(clear_new);
      ref_poisoned[t] := false;
    endif;
    undefine clear_rect[t];
  endfor;
  clear_value := clear_new;
  undefine clear_new;
  clear_step := CL_IDLE;
end;

-- =============================================================================
-- Surface commit
-- =============================================================================

rule "commit: earlier packets retired"
  commit_step = CM_WAIT & !packets_live()
==>
begin
  commit_step := CM_DEPTH;
end;

rule "commit: depth cache empty"
  commit_step = CM_DEPTH
  & forall g : TagId do tag[g].state = T_FREE endforall
  & forall t : Tile do depth_request[t] = R_NONE endforall
==>
begin
  commit_step := CM_HIZ;
end;

rule "commit: hiz empty"
  commit_step = CM_HIZ
  & forall t : Tile do
      hiz[t].state = L_INVALID & hiz_request[t] = R_NONE & !report[t].valid & !poison_hiz[t]
      & isundefined(ack_after[t])
    endforall
==>
begin
  commit_step := CM_STATE;
end;

rule "commit: tile table empty, entry replaced"
  commit_step = CM_STATE
  & forall t : Tile do
      tstate[t].state = L_INVALID & state_request[t] = R_NONE & !poison_tt[t]
    endforall
==>
begin
  for g : TagId do
    assert tag[g].state = T_FREE "commit with a depth line of the old entry";
  endfor;
  for t : Tile do
    assert hiz[t].state = L_INVALID & depth_request[t] = R_NONE & hiz_request[t] = R_NONE
      "commit with a HiZ line or request of the old entry";
  endfor;
  commit_step := CM_IDLE;
end;

-- =============================================================================
-- End of workload
-- =============================================================================

function quiescent() : boolean;
begin
  if items_left != 0 | packets_live() | event_active() then
    return false;
  endif;
  for t : Tile do
    if depth_request[t] != R_NONE | hiz_request[t] != R_NONE | state_request[t] != R_NONE
       | report[t].valid | poison_hiz[t] | poison_tt[t] | !isundefined(ack_after[t]) then
      return false;
    endif;
  endfor;
  return true;
end;

ruleset resident : 0..START_TILES do
rule "restart"
  quiescent()
==>
begin
  reset_all(resident = 1);
end;
endruleset;

-- =============================================================================
-- Properties
-- =============================================================================

-- A line in write-back cannot be read, so it is seen through its next fill
function hiz_record(t : Tile) : HizRecord;
begin
  if hiz[t].state = L_EVICTING then
    return hiz_wdata[t];
  endif;
  return mem_hiz[t];
end;

function hiz_view_poison(t : Tile) : boolean;
var r : HizRecord;
begin
  if hiz[t].state = L_VALID then
    return hiz[t].poison;
  endif;
  r := hiz_record(t);
  return r.poison & !state_view(t);
end;

function hiz_view(t : Tile) : Range;
var r : HizRecord;
begin
  if hiz[t].state = L_VALID then
    return hiz[t].range;
  endif;
  r := hiz_record(t);
  if state_view(t) then
    if r.poison then
      return point(clear_value);
    endif;
    return widen(r.range, clear_value);
  endif;
  return r.range;
end;

function data_view(t : Tile) : TileData;
var g : TagId;
begin
  if has_tag(t) then
    g := tag_of(t);
    if tag[g].state = T_RESIDENT then
      return tag[g].data;
    elsif tag[g].state = T_EVICTING then
      return depth_wdata[t];
    elsif tag[g].state = T_EVICT_STATE then
      return mem_depth[t];
    endif;
  endif;
  if state_view(t) then
    return fill_value(clear_value);
  endif;
  return mem_depth[t];
end;

function sum_units() : 0..NUM_TAGS;
var n : 0..NUM_TAGS;
begin
  n := 0;
  for g : TagId do
    if tag[g].state = T_FILLING | tag[g].state = T_FILLED
       | (tag[g].state = T_RESIDENT & !tag[g].poisoned) then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function sum_miss() : 0..NUM_TAGS;
var n : 0..NUM_TAGS;
begin
  n := 0;
  for g : TagId do
    if tag[g].state = T_FILLING | tag[g].state = T_FILLED then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function clearing(t : Tile) : boolean;
begin
  return clear_busy() & !isundefined(clear_rect[t]) & clear_rect[t];
end;

-- Complex results are compared inside functions, because the generated C
-- cannot return a record into a quantifier.
function hiz_holds(t : Tile) : boolean;
var r : Range;
begin
  if hiz_view_poison(t) then
    return false;
  endif;
  r := hiz_view(t);
  return contains(r, ref[t]);
end;

function data_matches(t : Tile) : boolean;
var d : TileData;
begin
  d := data_view(t);
  return d = ref[t];
end;

invariant "one tag entry per tile"
  forall g : TagId do forall h : TagId do
    (g != h & tag[g].state != T_FREE & tag[h].state != T_FREE) -> tag[g].tile != tag[h].tile
  endforall endforall;

invariant "pins match the packets holding the tile"
  forall g : TagId do
    (tag[g].state = T_RESIDENT | tag[g].state = T_FILLING | tag[g].state = T_FILLED)
      -> tag[g].pins = pins_expected(tag[g].tile)
  endforall;

invariant "hit-queue packets find their tile resident"
  forall p : PacketId do
    packet[p].stage = P_HIT_QUEUE
      -> (has_tag(packet[p].tile) & tag[tag_of(packet[p].tile)].state = T_RESIDENT)
  endforall;

invariant "units conserved"
  free_units + sum_units() = UNIT_TILES;

invariant "miss entries conserved"
  free_miss + sum_miss() = NUM_MISS;

invariant "HiZ range holds the tile contents"
  forall t : Tile do
    (!ref_poisoned[t] & !clearing(t)) -> hiz_holds(t)
  endforall;

invariant "HiZ poison only on a poisoned tile"
  forall t : Tile do
    (hiz_view_poison(t) & !clearing(t)) -> ref_poisoned[t]
  endforall;

invariant "no write lost"
  forall t : Tile do
    (!ref_poisoned[t] & !clearing(t) & !tile_in_flight(t)) -> data_matches(t)
  endforall;

-- Scenarios that must be reached. A scenario of a feature that a run leaves
-- out is reached trivially in that run.

function unit_wait_behind_miss() : boolean;
begin
  for older : PacketId do
    for p : PacketId do
      if older < p & packet[older].stage = P_MISS_QUEUE & packet[p].stage = P_TAG_QUEUE then
        if packet[p].late & head_of(p) & !has_tag(packet[p].tile) & free_units = 0 then
          return true;
        endif;
      endif;
    endfor;
  endfor;
  return false;
end;

function hit_passes_miss() : boolean;
begin
  for older : PacketId do
    for p : PacketId do
      if older < p & packet[older].stage = P_MISS_QUEUE then
        if packet[p].stage = P_AT_SHADER | packet[p].stage = P_RETURNED
           | packet[p].stage = P_COMPLETE then
          return true;
        endif;
      endif;
    endfor;
  endfor;
  return false;
end;

function report_will_apply(t : Tile) : boolean;
begin
  if !report[t].valid | hiz[t].state != L_VALID then
    return false;
  endif;
  if hiz[t].poison | isundefined(hiz[t].seq) then
    return false;
  endif;
  return hiz[t].seq = report[t].seq & hiz[t].range != report[t].range;
end;

function union_installed(t : Tile) : boolean;
begin
  if hiz[t].state != L_VALID | clear_step != CL_IDLE then
    return false;
  endif;
  if hiz[t].poison | !hiz[t].dirty | !isundefined(hiz[t].seq) | mem_hiz[t].poison then
    return false;
  endif;
  return state_view(t) & hiz[t].range != mem_hiz[t].range;
end;

function poisoned_by(f : Fault; queued_behind : boolean) : boolean;
begin
  for g : TagId do
    if tag[g].state = T_RESIDENT then
      if tag[g].poisoned then
        if tag[g].cause = f & (!queued_behind | miss_queued(tag[g].tile)) then
          return true;
        endif;
      endif;
    endif;
  endfor;
  return false;
end;

function aged_resident() : boolean;
begin
  for g : TagId do
    if tag[g].state = T_RESIDENT then
      if !tag[g].poisoned then
        if tag[g].dirty & isundefined(tag[g].refseq) then
          return true;
        endif;
      endif;
    endif;
  endfor;
  return false;
end;

function marker_behind_descriptor() : boolean;
begin
  for t : Tile do
    if !isundefined(ack_after[t]) then
      for p : PacketId do
        if p < ack_after[t] & packet[p].stage = P_TAG_QUEUE then
          return true;
        endif;
      endfor;
    endif;
  endfor;
  return false;
end;

cover "older miss holds the only unit while a younger shader-depth packet waits"
  NUM_PACKETS < 2 | UNIT_TILES > 1 | START_TILES = 0 | unit_wait_behind_miss();

cover "younger hit-queue packet passes an older miss-queue packet"
  NUM_PACKETS < 2 | UNIT_TILES < 2 | hit_passes_miss();

cover "range report that the HiZ will apply"
  exists t : Tile do report_will_apply(t) endexists;

cover "range report that the HiZ will drop"
  exists t : Tile do report[t].valid & !report_will_apply(t) endexists;

cover "reference number aged out on a resident tile"
  NUM_PACKETS < 2 | aged_resident();

cover "HiZ fill of a cleared tile installs a range that differs from memory"
  NUM_PACKETS < 2 | exists t : Tile do union_installed(t) endexists;

cover "tile re-filled from memory after its write-back"
  NUM_CLEARS > 0 | NUM_PACKETS < 2
  | exists t : Tile do depth_request[t] = R_READ & !ref_poisoned[t] endexists;

cover "fill error with a packet queued behind the fill"
  NUM_ERRORS = 0 | NUM_PACKETS < 2 | poisoned_by(F_FILL, true);

cover "rejected block with a packet queued behind the fill"
  NUM_ERRORS = 0 | NUM_PACKETS < 2 | poisoned_by(F_BLOCK, true);

cover "write-back error"
  NUM_ERRORS = 0 | poisoned_by(F_WRITE, false);

cover "HiZ poison marker behind a descriptor"
  NUM_ERRORS = 0 | NUM_PACKETS < 2 | marker_behind_descriptor();

cover "fast clear writes out a cleared tile with the old value"
  NUM_CLEARS = 0 | exists t : Tile do depth_request[t] = R_EXPAND endexists;

cover "fast clear drops a dirty resident tile"
  NUM_CLEARS = 0 | (clear_step = CL_DROP
    & exists g : TagId do tag[g].state = T_RESIDENT & clear_rect[tag[g].tile] & tag[g].dirty endexists);

cover "fast clear rewrites a resident HiZ entry"
  NUM_CLEARS = 0 | (clear_step = CL_HIZ
    & exists t : Tile do clear_rect[t] & hiz[t].state = L_VALID endexists);

cover "fast clear of a poisoned tile"
  NUM_CLEARS = 0 | NUM_ERRORS = 0
  | (clear_step = CL_DROP & exists t : Tile do clear_rect[t] & ref_poisoned[t] endexists);

cover "surface commit writes back a depth tile"
  NUM_COMMITS = 0 | (commit_step = CM_DEPTH & exists t : Tile do depth_request[t] = R_WRITE endexists);

cover "surface commit writes back a HiZ line"
  NUM_COMMITS = 0 | (commit_step = CM_HIZ & exists t : Tile do hiz_request[t] = R_WRITE endexists);

cover "surface commit writes back a tile-state line"
  NUM_COMMITS = 0 | (commit_step = CM_STATE & exists t : Tile do state_request[t] = R_WRITE endexists);

liveness "workload completes"
  items_left = 0 & !packets_live() & !event_active();
