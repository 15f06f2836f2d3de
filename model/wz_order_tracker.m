-- =============================================================================
-- wz_order_tracker.m : Ordering tracker, cycle by cycle
-- =============================================================================

-- Sizes
const
  NUM_QUADS     : 4;  -- quads in one workload
  RING_SIZE     : 3;  -- order ring entries
  NUM_SLOTS     : 2;  -- late slots
  NUM_POSITIONS : 3;  -- quad positions (surface, tile, quad)
  NUM_ENTRIES   : 2;  -- hazard table entries, position 2 aliases position 1
  NUM_TILES     : 2;
  RELEASE_BOUND : 1;  -- cycles an oldest, resident quad may stay queued

type
  QuadId     : 0..NUM_QUADS - 1;
  QuadCount  : 0..NUM_QUADS;
  Position   : 0..NUM_POSITIONS - 1;
  EntryId    : 0..NUM_ENTRIES - 1;
  TileId     : 0..NUM_TILES - 1;
  SlotCount  : 0..NUM_SLOTS;
  WaitCount  : 0..RELEASE_BOUND + 1;

  Mode  : enum { EARLY, EARLY_REJECT, LATE };
  Stage : enum { UNSENT, HIT_QUEUE, MISS_QUEUE, AT_SHADER, RETURNED, FINISHED, RETIRED };

  Quad : record
    stage        : Stage;
    mode         : Mode;
    position     : Position;
    has_slot     : boolean;
    late_pending : boolean;  -- counted in the hazard table
    pending      : boolean;  -- depth update not yet done (check only)
  end;

  HazardEntry : record
    count : QuadCount;
    bad   : boolean;         -- parity error, count unknown
  end;

var
  quad          : array [QuadId] of Quad;
  sent          : QuadCount;
  retired       : QuadCount;
  fill_pending  : array [TileId] of boolean;
  hazard        : array [EntryId] of HazardEntry;
  free_slots    : SlotCount;
  recovering    : boolean;
  parity_budget : 0..1;
  oldest_wait   : WaitCount;

-- =============================================================================
-- Position maps
-- =============================================================================

function entry_of(position : Position) : EntryId;
begin
  if position = 0 then
    return 0;
  else
    return 1;
  endif;
end;

function tile_of(position : Position) : TileId;
begin
  if position = 2 then
    return 1;
  else
    return 0;
  endif;
end;

-- =============================================================================
-- Ring and queue views
-- =============================================================================

function is_oldest(q : QuadId) : boolean;
begin
  return retired < sent & q = retired;
end;

function queued(q : QuadId) : boolean;
begin
  return quad[q].stage = HIT_QUEUE | quad[q].stage = MISS_QUEUE;
end;

-- Queues are in order, so the head is the lowest id in the queue
function is_head(q : QuadId) : boolean;
begin
  if !queued(q) then
    return false;
  endif;
  for older : QuadId do
    if older < q & quad[older].stage = quad[q].stage then
      return false;
    endif;
  endfor;
  return true;
end;

function ready(q : QuadId) : boolean;
begin
  if quad[q].stage = HIT_QUEUE then
    return true;
  endif;
  return quad[q].stage = MISS_QUEUE & !fill_pending[tile_of(quad[q].position)];
end;

function tile_queue(t : TileId) : Stage;
begin
  for q : QuadId do
    if queued(q) & tile_of(quad[q].position) = t then
      return quad[q].stage;
    endif;
  endfor;
  return UNSENT;
end;

function tile_busy(t : TileId) : boolean;
begin
  for q : QuadId do
    if q >= retired & q < sent & tile_of(quad[q].position) = t then
      return true;
    endif;
  endfor;
  return false;
end;

-- The tag stage may send a quad of an idle tile to either queue
function miss_choice(t : TileId) : boolean;
begin
  return !fill_pending[t] & tile_queue(t) = UNSENT & !tile_busy(t);
end;

-- A kill choice matters only when an early-testing quad heads a queue
function early_head() : boolean;
begin
  for q : QuadId do
    if is_head(q) then
      if quad[q].mode != LATE then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

-- A quad whose early stage reads the buffer waits on a non-zero count
function hazard_wait(q : QuadId) : boolean;
var e : EntryId;
begin
  e := entry_of(quad[q].position);
  if quad[q].mode = LATE | is_oldest(q) then
    return false;
  endif;
  if hazard[e].bad then
    return true;
  endif;
  return hazard[e].count != 0;
end;

-- One slot is always kept for the oldest unretired quad
function slot_free(q : QuadId) : boolean;
begin
  if is_oldest(q) then
    return free_slots >= 1;
  endif;
  return free_slots >= 2;
end;

-- The oldest quad issues even during parity recovery, because the pending
-- late updates that recovery waits for can only retire after it.
function may_issue(q : QuadId) : boolean;
begin
  if !(is_head(q) & ready(q) & slot_free(q)) then
    return false;
  endif;
  if is_oldest(q) then
    return true;
  endif;
  return !recovering & !hazard[entry_of(quad[q].position)].bad & !hazard_wait(q);
end;

function in_flight(q : QuadId) : boolean;
begin
  return quad[q].stage != UNSENT & quad[q].stage != RETIRED;
end;

-- Every older update of the same position has landed
procedure check_order(q : QuadId);
begin
  for older : QuadId do
    if older < q & older >= retired & older < sent then
      assert !(quad[older].pending & quad[older].position = quad[q].position)
        "position updated out of primitive order";
    endif;
  endfor;
end;

-- =============================================================================
-- Start
-- =============================================================================

procedure reset_all();
begin
  for q : QuadId do
    undefine quad[q];
    quad[q].stage := UNSENT;
  endfor;
  sent := 0;
  retired := 0;
  for t : TileId do
    fill_pending[t] := false;
  endfor;
  for e : EntryId do
    hazard[e].count := 0;
    hazard[e].bad := false;
  endfor;
  free_slots := NUM_SLOTS;
  recovering := false;
  parity_budget := 1;
  oldest_wait := 0;
end;

startstate "reset"
begin
  reset_all();
end;

-- =============================================================================
-- Inputs
-- =============================================================================

-- Inputs change between clock edges, so every rule below is registered before
-- the next cycle reads it. Several inputs may arrive between two edges, which
-- covers the two-quad ports of the tag stage and the shader return.

-- Tag stage: ring entry and queue, in primitive order
ruleset in_mode : Mode; in_position : Position; in_miss : boolean do
rule "tag stage"
  sent < NUM_QUADS & sent - retired < RING_SIZE
  & (!in_miss | miss_choice(tile_of(in_position)))
==>
var
  t       : TileId;
  q_stage : Stage;
begin
  t := tile_of(in_position);
  q_stage := tile_queue(t);
  if q_stage = UNSENT then
    if fill_pending[t] then
      q_stage := MISS_QUEUE;
    elsif in_miss then
      q_stage := MISS_QUEUE;
      fill_pending[t] := true;
    else
      q_stage := HIT_QUEUE;
    endif;
  endif;
  quad[sent].stage := q_stage;
  quad[sent].mode := in_mode;
  quad[sent].position := in_position;
  quad[sent].has_slot := false;
  quad[sent].late_pending := false;
  quad[sent].pending := true;
  sent := sent + 1;
end;
endruleset;

-- Shader return, in any order
ruleset q : QuadId do
rule "shader return"
  quad[q].stage = AT_SHADER
==>
begin
  if quad[q].mode = EARLY then
    quad[q].has_slot := false;
    free_slots := free_slots + 1;
    quad[q].stage := FINISHED;
  else
    quad[q].stage := RETURNED;
  endif;
end;
endruleset;

ruleset t : TileId do
rule "fill arrives"
  fill_pending[t]
==>
begin
  fill_pending[t] := false;
end;
endruleset;

ruleset e : EntryId do
rule "hazard parity error"
  parity_budget = 1
==>
begin
  parity_budget := 0;
  hazard[e].bad := true;
  undefine hazard[e].count;
end;
endruleset;

-- =============================================================================
-- One clock cycle
-- =============================================================================

ruleset in_kill : boolean do
rule "cycle"
  !in_kill | early_head()
==>
var
  chosen      : 0..NUM_QUADS;
  head        : QuadId;
  e           : EntryId;
  detect      : boolean;
  any_pending : boolean;
begin
  -- Start-of-cycle decisions
  chosen := NUM_QUADS;
  for q : QuadId do
    if chosen = NUM_QUADS & may_issue(q) then
      chosen := q;
    endif;
  endfor;
  detect := false;
  for q : QuadId do
    if is_head(q) & ready(q) & hazard[entry_of(quad[q].position)].bad then
      detect := true;
    endif;
  endfor;

  -- Retirement and late test
  if retired < sent then
    head := retired;
    if quad[head].stage = FINISHED then
      undefine quad[head];
      quad[head].stage := RETIRED;
      retired := retired + 1;
    elsif quad[head].stage = RETURNED then
      check_order(head);
      e := entry_of(quad[head].position);
      if hazard[e].bad then
        detect := true;
      else
        assert hazard[e].count > 0 "hazard count underflow";
        hazard[e].count := hazard[e].count - 1;
      endif;
      free_slots := free_slots + 1;
      undefine quad[head];
      quad[head].stage := RETIRED;
      retired := retired + 1;
    endif;
  endif;

  -- Data stage: hazard check and increment, slot, early test
  if chosen != NUM_QUADS then
    e := entry_of(quad[chosen].position);
    free_slots := free_slots - 1;
    quad[chosen].has_slot := true;
    if quad[chosen].mode != LATE then
      check_order(chosen);
    endif;
    if quad[chosen].mode != LATE & in_kill then
      -- killed by the early test, slot returned at once
      free_slots := free_slots + 1;
      quad[chosen].has_slot := false;
      quad[chosen].pending := false;
      quad[chosen].stage := FINISHED;
    elsif quad[chosen].mode = EARLY then
      quad[chosen].pending := false;
      quad[chosen].stage := AT_SHADER;
    else
      if !hazard[e].bad then
        hazard[e].count := hazard[e].count + 1;
      endif;
      quad[chosen].late_pending := true;
      quad[chosen].stage := AT_SHADER;
    endif;
  endif;

  -- Hazard parity recovery
  if detect then
    recovering := true;
  endif;
  if recovering then
    any_pending := false;
    for q : QuadId do
      if in_flight(q) then
        if quad[q].late_pending then
          any_pending := true;
        endif;
      endif;
    endfor;
    if !any_pending then
      for x : EntryId do
        if hazard[x].bad then
          hazard[x].bad := false;
          hazard[x].count := 0;
        endif;
      endfor;
      recovering := false;
    endif;
  endif;

  -- Release bound of the oldest quad
  if retired < sent & queued(retired) & ready(retired) then
    if oldest_wait <= RELEASE_BOUND then
      oldest_wait := oldest_wait + 1;
    endif;
  else
    oldest_wait := 0;
  endif;
end;
endruleset;

-- Every quad has retired, so the workload starts again
rule "restart"
  sent = NUM_QUADS & retired = NUM_QUADS
==>
begin
  reset_all();
end;

-- =============================================================================
-- Properties
-- =============================================================================

function late_count(e : EntryId) : QuadCount;
var n : QuadCount;
begin
  n := 0;
  for q : QuadId do
    if in_flight(q) then
      if entry_of(quad[q].position) = e & quad[q].late_pending then
        n := n + 1;
      endif;
    endif;
  endfor;
  return n;
end;

function slots_held(younger_only : boolean) : QuadCount;
var n : QuadCount;
begin
  n := 0;
  for q : QuadId do
    if in_flight(q) then
      if quad[q].has_slot & !(younger_only & q = retired) then
        n := n + 1;
      endif;
    endif;
  endfor;
  return n;
end;

invariant "oldest quad released within the bound"
  oldest_wait <= RELEASE_BOUND;

invariant "ring never overfills"
  sent - retired <= RING_SIZE;

invariant "hazard count equals pending late updates"
  forall e : EntryId do
    !hazard[e].bad -> hazard[e].count = late_count(e)
  endforall;

invariant "slots conserved"
  free_slots + slots_held(false) = NUM_SLOTS;

invariant "younger quads leave a slot for the oldest"
  slots_held(true) <= NUM_SLOTS - 1;

-- Scenarios that must be reached

function younger_late_slots() : QuadCount;
var n : QuadCount;
begin
  n := 0;
  for q : QuadId do
    if in_flight(q) & q != retired then
      if quad[q].has_slot & quad[q].late_pending then
        n := n + 1;
      endif;
    endif;
  endfor;
  return n;
end;

function younger_late_pending() : boolean;
begin
  for q : QuadId do
    if in_flight(q) & q != retired then
      if quad[q].late_pending then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

function true_hazard_wait() : boolean;
begin
  for q : QuadId do
    if is_head(q) & ready(q) & hazard_wait(q) then
      for older : QuadId do
        if older < q & in_flight(older) then
          if quad[older].late_pending & quad[older].position = quad[q].position then
            return true;
          endif;
        endif;
      endfor;
    endif;
  endfor;
  return false;
end;

function aliased_count_at_oldest() : boolean;
begin
  if !(retired < sent) then
    return false;
  endif;
  if !(queued(retired) & ready(retired)) then
    return false;
  endif;
  return quad[retired].mode != LATE & !hazard[entry_of(quad[retired].position)].bad
         & hazard[entry_of(quad[retired].position)].count != 0;
end;

function younger_returned_first() : boolean;
begin
  for q : QuadId do
    for older : QuadId do
      if older < q & in_flight(q) & in_flight(older) then
        if quad[q].stage = RETURNED & quad[older].stage = AT_SHADER then
          return true;
        endif;
      endif;
    endfor;
  endfor;
  return false;
end;

cover "younger late quads hold every slot but one ahead of an older miss"
  retired < sent & younger_late_slots() = NUM_SLOTS - 1
  & (retired < sent -> quad[retired].stage = MISS_QUEUE);

cover "oldest quad meets a count left by an aliased younger quad"
  aliased_count_at_oldest();

cover "younger quad waits on a true same-position hazard"
  true_hazard_wait();

cover "parity recovery with the oldest queued and a younger late update pending"
  recovering & retired < sent & younger_late_pending()
  & (retired < sent -> queued(retired));

cover "order ring full"
  sent - retired = RING_SIZE;

cover "shader returns out of order"
  younger_returned_first();

liveness "every quad retires"
  sent = NUM_QUADS & retired = NUM_QUADS;
