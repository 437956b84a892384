-- =============================================================================
-- hw_l2_msgs.m : request, bank, MSHR, WBB and memory messages
-- =============================================================================

const
  NUM_LINES   : 3;
  NUM_WAYS    : 2;
  NUM_PARTS   : 2;
  NUM_MSHRS   : 2;
  NUM_REQS    : 2;
  NUM_TARGETS : 2;
  MAX_VERSION : 2;
  MAX_WRITES  : 2;

type
  Line    : scalarset(NUM_LINES);
  Way     : 0..NUM_WAYS-1;
  Part    : 0..NUM_PARTS-1;
  Mshr    : 0..NUM_MSHRS-1;
  ReqIdx  : 0..NUM_REQS-1;
  ReqCnt  : 0..NUM_REQS;
  Version : 0..MAX_VERSION;
  Rrpv    : 0..3;
  Mask    : array [Way] of boolean;

  TagState : enum { T_INVALID, T_PENDING, T_CLEAN, T_DIRTY };

  WayEntry : record
    state   : TagState;
    tag     : Line;
    slot    : Version;   -- data slot version (the victim while pending)
    rrpv    : Rrpv;
  end;

  MshrState : enum { M_FREE, M_WAIT_WBB, M_NEED_READ, M_READ, M_READY };

  MshrEntry : record
    state        : MshrState;
    line         : Line;
    part         : Part;
    has_way      : boolean;
    way          : Way;
    superseded   : boolean;
    victim       : boolean;
    victim_line  : Line;
    victim_dirty : boolean;
    victim_mark  : boolean;
    write        : boolean;   -- allocated by a write
    dirty        : boolean;   -- line buffer holds dirty data
    dirty_mark   : boolean;
    buffer       : Version;
  end;

  ReqState : enum { R_NEW, R_RETRY, R_TARGET, R_WAIT, R_RELEASED };

  ReqEntry : record
    write   : boolean;
    line    : Line;
    part    : Part;
    state   : ReqState;
    mshr    : Mshr;
    min_ver : Version;
  end;

  WbbEntry : record
    valid   : boolean;
    line    : Line;
    full    : boolean;
    data    : Version;   -- full line version, or the new version of a partial write
    base    : Version;   -- version a partial write expects in memory
    mark    : boolean;
  end;

  ReadChannel : record
    valid : boolean;
    line  : Line;
  end;

  MaintState : enum { MT_IDLE, MT_WALK, MT_DRAIN, MT_DONE };

  Outcome : enum { O_HIT, O_PENDING, O_WAIT_OTHER, O_VICTIM, O_WBB_FULL, O_WBB_PARTIAL, O_MEMORY };

var
  tags        : array [Way] of WayEntry;
  mshrs       : array [Mshr] of MshrEntry;
  reqs        : array [ReqIdx] of ReqEntry;
  num_reqs    : ReqCnt;
  wbb         : WbbEntry;
  memory      : array [Line] of Version;
  read_chan   : array [Mshr] of ReadChannel;
  masks       : array [Part] of Mask;
  mask_done   : boolean;
  maint       : MaintState;
  clean_floor : array [Line] of Version;
  -- ghosts
  latest      : array [Line] of Version;
  acked       : array [Line] of Version;

-- =============================================================================
-- helpers
-- =============================================================================

function mask_empty(p : Part) : boolean;
begin
  return forall w : Way do !masks[p][w] end;
end;

function free_mshr_exists() : boolean;
begin
  return exists m : Mshr do mshrs[m].state = M_FREE end;
end;

function first_free_mshr() : Mshr;
begin
  for m : Mshr do
    if mshrs[m].state = M_FREE then return m; endif;
  end;
  error "no free MSHR";
end;

function targets_of(m : Mshr) : ReqCnt;
var n : ReqCnt;
begin
  n := 0;
  for i : ReqIdx do
    if i < num_reqs & reqs[i].state = R_TARGET then
      if reqs[i].mshr = m then n := n + 1; endif;
    endif;
  end;
  return n;
end;

function installed_way(l : Line) : Way;
begin
  for w : Way do
    if (tags[w].state = T_CLEAN | tags[w].state = T_DIRTY) & tags[w].tag = l then return w; endif;
  end;
  error "line not installed";
end;

function is_installed(l : Line) : boolean;
begin
  return exists w : Way do (tags[w].state = T_CLEAN | tags[w].state = T_DIRTY) & tags[w].tag = l end;
end;

-- live MSHR that will answer merges for the line
function is_pending(l : Line) : boolean;
begin
  return exists m : Mshr do mshrs[m].state != M_FREE & !mshrs[m].superseded & mshrs[m].line = l end;
end;

function pending_mshr(l : Line) : Mshr;
begin
  for m : Mshr do
    if mshrs[m].state != M_FREE & !mshrs[m].superseded & mshrs[m].line = l then return m; endif;
  end;
  error "line not pending";
end;

-- superseded MSHR holding write data
function blocking_mshr_exists(l : Line; w : boolean) : boolean;
begin
  return exists m : Mshr do
    mshrs[m].state != M_FREE & mshrs[m].superseded & mshrs[m].line = l & (mshrs[m].write | mshrs[m].dirty | w)
  end;
end;

function blocking_mshr(l : Line; w : boolean) : Mshr;
begin
  for m : Mshr do
    if mshrs[m].state != M_FREE & mshrs[m].superseded & mshrs[m].line = l & (mshrs[m].write | mshrs[m].dirty | w) then
      return m;
    endif;
  end;
  error "no blocking MSHR";
end;

function is_victim(l : Line) : boolean;
begin
  return exists m : Mshr do mshrs[m].state != M_FREE & mshrs[m].victim & mshrs[m].victim_line = l end;
end;

function victim_holder(l : Line) : Mshr;
begin
  for m : Mshr do
    if mshrs[m].state != M_FREE & mshrs[m].victim & mshrs[m].victim_line = l then return m; endif;
  end;
  error "not a victim";
end;

function wbb_has(l : Line) : boolean;
begin
  return wbb.valid & wbb.line = l;
end;

-- line match in priority order
function classify(l : Line; w : boolean; released : boolean) : Outcome;
begin
  if is_installed(l) then return O_HIT; endif;
  if is_pending(l) then return O_PENDING; endif;
  if blocking_mshr_exists(l, released & w) then return O_WAIT_OTHER; endif;
  if is_victim(l) then return O_VICTIM; endif;
  if wbb_has(l) then
    if wbb.full then return O_WBB_FULL; else return O_WBB_PARTIAL; endif;
  endif;
  return O_MEMORY;
end;

-- victim choice, SRRIP within the mask
function choose_way(p : Part) : Way;
var best : Way; found : boolean; top : Rrpv;
begin
  found := false;
  for w : Way do
    if !found & masks[p][w] & tags[w].state = T_INVALID then best := w; found := true; endif;
  end;
  if found then return best; endif;
  top := 0;
  for w : Way do
    if masks[p][w] & (!found | tags[w].rrpv > top) then best := w; top := tags[w].rrpv; found := true; endif;
  end;
  return best;
end;

procedure clear_mshr(m : Mshr);
begin
  undefine mshrs[m];
  mshrs[m].state := M_FREE;
end;

procedure clear_way(w : Way);
begin
  undefine tags[w];
  tags[w].state := T_INVALID;
end;

procedure remove_req(i : ReqIdx);
begin
  for j : ReqIdx do
    if j >= i & j + 1 < num_reqs then reqs[j] := reqs[j + 1]; endif;
  end;
  undefine reqs[num_reqs - 1];
  num_reqs := num_reqs - 1;
end;

-- same-ID order: no older request of the same ID, line and channel still open
procedure check_order(i : ReqIdx);
begin
  for j : ReqIdx do
    if j < i then
      if reqs[j].part = reqs[i].part & reqs[j].line = reqs[i].line & reqs[j].write = reqs[i].write then
        error "order: response overtakes an older same-ID request to the line";
      endif;
    endif;
  end;
end;

procedure answer_read(i : ReqIdx; v : Version);
begin
  check_order(i);
  if v < reqs[i].min_ver then
    error "data: read returns a version older than an acknowledged write";
  endif;
  remove_req(i);
end;

procedure answer_write(i : ReqIdx; v : Version);
begin
  check_order(i);
  if v > acked[reqs[i].line] then acked[reqs[i].line] := v; endif;
  remove_req(i);
end;

-- merge a write into a copy of version base, return the new version
function perform(l : Line; base : Version) : Version;
begin
  if base != latest[l] then
    error "data: write merged into a stale copy";
  endif;
  return latest[l] + 1;
end;

procedure merge_buffer(m : Mshr);
var l : Line;
begin
  l := mshrs[m].line;
  latest[l] := perform(l, mshrs[m].buffer);
  mshrs[m].buffer := latest[l];
  mshrs[m].dirty := true;
end;

-- =============================================================================
-- lookup and data movement
-- =============================================================================

-- a released request that still needs a resource
function released_ready(i : ReqIdx) : boolean;
var o : Outcome; l : Line;
begin
  l := reqs[i].line;
  o := classify(l, reqs[i].write, true);
  switch o
  case O_HIT, O_WAIT_OTHER:
    return true;
  case O_PENDING:
    return true;
  case O_VICTIM, O_WBB_FULL, O_WBB_PARTIAL:
    return free_mshr_exists();
  case O_MEMORY:
    if reqs[i].write then return !wbb.valid; endif;
    return free_mshr_exists();
  endswitch;
  return false;
end;

procedure allocate_source(m : Mshr; i : ReqIdx; o : Outcome);
var l : Line; h : Mshr; hw : Way;
begin
  l := reqs[i].line;
  switch o
  case O_VICTIM:
    h := victim_holder(l);
    hw := mshrs[h].way;
    mshrs[m].buffer := tags[hw].slot;
    mshrs[m].state := M_READY;
    -- dirty state moves with the copy, the old record is cancelled
    if mshrs[h].victim_dirty then
      mshrs[m].dirty := true;
      mshrs[m].dirty_mark := mshrs[h].victim_mark;
    endif;
    mshrs[h].victim := false;
    undefine mshrs[h].victim_line;
    undefine mshrs[h].victim_dirty;
    undefine mshrs[h].victim_mark;
    if reqs[i].write then merge_buffer(m); endif;
  case O_WBB_FULL:
    mshrs[m].buffer := wbb.data;
    mshrs[m].state := M_READY;
    if reqs[i].write then merge_buffer(m); endif;
  case O_WBB_PARTIAL:
    mshrs[m].state := M_WAIT_WBB;
  case O_MEMORY:
    mshrs[m].state := M_NEED_READ;
  endswitch;
  reqs[i].state := R_TARGET;
  reqs[i].mshr := m;
end;

procedure init_mshr(m : Mshr; i : ReqIdx);
begin
  mshrs[m].state := M_NEED_READ;
  mshrs[m].line := reqs[i].line;
  mshrs[m].part := reqs[i].part;
  mshrs[m].superseded := false;
  mshrs[m].victim := false;
  mshrs[m].write := reqs[i].write;
  mshrs[m].dirty := false;
  mshrs[m].dirty_mark := false;
  mshrs[m].has_way := false;
end;

procedure do_hit(i : ReqIdx; touch : boolean);
var w : Way; l : Line;
begin
  l := reqs[i].line;
  w := installed_way(l);
  if touch & masks[reqs[i].part][w] then tags[w].rrpv := 0; endif;
  if reqs[i].write then
    latest[l] := perform(l, tags[w].slot);
    tags[w].slot := latest[l];
    tags[w].state := T_DIRTY;
    answer_write(i, latest[l]);
  else
    answer_read(i, tags[w].slot);
  endif;
end;

procedure do_pending(i : ReqIdx; touch : boolean);
var m : Mshr;
begin
  m := pending_mshr(reqs[i].line);
  if touch & mshrs[m].has_way then
    if masks[reqs[i].part][mshrs[m].way] then tags[mshrs[m].way].rrpv := 0; endif;
  endif;
  reqs[i].mshr := m;
  if !reqs[i].write & targets_of(m) < NUM_TARGETS then
    reqs[i].state := R_TARGET;
  else
    reqs[i].state := R_WAIT;
  endif;
end;

procedure lookup(i : ReqIdx);
var o : Outcome; m : Mshr; h : Mshr; w : Way; p : Part; l : Line; top : Rrpv;
begin
  l := reqs[i].line;
  p := reqs[i].part;
  o := classify(l, reqs[i].write, false);
  switch o
  case O_HIT:
    do_hit(i, true);
  case O_PENDING:
    do_pending(i, true);
  case O_WAIT_OTHER:
    reqs[i].mshr := blocking_mshr(l, false);
    reqs[i].state := R_WAIT;
  else
    if !free_mshr_exists() then
      reqs[i].state := R_RETRY;
    else
      m := first_free_mshr();
      init_mshr(m, i);
      if !mask_empty(p) then
        w := choose_way(p);
        if tags[w].state != T_INVALID then
          -- age the candidates
          top := 0;
          for v : Way do
            if masks[p][v] & tags[v].rrpv > top then top := tags[v].rrpv; endif;
          end;
          for v : Way do
            if masks[p][v] then tags[v].rrpv := tags[v].rrpv + (3 - top); endif;
          end;
        endif;
        if tags[w].state = T_PENDING then
          -- supersede the way's MSHR and take over its victim record
          h := pending_mshr(tags[w].tag);
          mshrs[h].superseded := true;
          mshrs[h].has_way := false;
          undefine mshrs[h].way;
          mshrs[m].victim := mshrs[h].victim;
          if mshrs[h].victim then
            mshrs[m].victim_line := mshrs[h].victim_line;
            mshrs[m].victim_dirty := mshrs[h].victim_dirty;
            mshrs[m].victim_mark := mshrs[h].victim_mark;
          endif;
          mshrs[h].victim := false;
          undefine mshrs[h].victim_line;
          undefine mshrs[h].victim_dirty;
          undefine mshrs[h].victim_mark;
        elsif tags[w].state != T_INVALID then
          mshrs[m].victim := true;
          mshrs[m].victim_line := tags[w].tag;
          mshrs[m].victim_dirty := tags[w].state = T_DIRTY;
          mshrs[m].victim_mark := false;
        endif;
        tags[w].state := T_PENDING;
        tags[w].tag := l;
        tags[w].rrpv := 2;
        mshrs[m].has_way := true;
        mshrs[m].way := w;
      endif;
      allocate_source(m, i, o);
    endif;
  endswitch;
end;

procedure data_movement(i : ReqIdx);
var o : Outcome; m : Mshr; l : Line;
begin
  l := reqs[i].line;
  o := classify(l, reqs[i].write, true);
  switch o
  case O_HIT:
    do_hit(i, false);
  case O_PENDING:
    do_pending(i, false);
  case O_WAIT_OTHER:
    reqs[i].mshr := blocking_mshr(l, reqs[i].write);
    reqs[i].state := R_WAIT;
  case O_MEMORY:
    if reqs[i].write then
      -- write-around
      wbb.valid := true;
      wbb.line := l;
      wbb.full := false;
      wbb.base := latest[l];
      latest[l] := latest[l] + 1;
      wbb.data := latest[l];
      wbb.mark := false;
      answer_write(i, latest[l]);
    else
      m := first_free_mshr();
      init_mshr(m, i);
      allocate_source(m, i, o);
    endif;
  else
    m := first_free_mshr();
    init_mshr(m, i);
    allocate_source(m, i, o);
  endswitch;
end;

-- =============================================================================
-- guards
-- =============================================================================

function can_dispatch(i : ReqIdx) : boolean;
begin
  if i >= num_reqs then return false; endif;
  if reqs[i].state != R_NEW & reqs[i].state != R_RETRY then return false; endif;
  if reqs[i].state = R_RETRY & !free_mshr_exists() then return false; endif;
  -- partition and set chain, line and ID chain
  for j : ReqIdx do
    if j < i then
      if reqs[j].part = reqs[i].part & (reqs[j].state = R_NEW | reqs[j].state = R_RETRY) then return false; endif;
      if reqs[j].part = reqs[i].part & reqs[j].line = reqs[i].line & reqs[j].write = reqs[i].write then return false; endif;
    endif;
  end;
  return true;
end;

function can_release(i : ReqIdx) : boolean;
begin
  return i < num_reqs & reqs[i].state = R_RELEASED & released_ready(i);
end;

function can_issue_read(m : Mshr) : boolean;
begin
  return mshrs[m].state = M_NEED_READ & !wbb_has(mshrs[m].line) & !read_chan[m].valid;
end;

function can_evict_victim(m : Mshr) : boolean;
begin
  if mshrs[m].state != M_READY | !mshrs[m].victim | wbb.valid then return false; endif;
  return mshrs[m].victim_dirty;
end;

function installs(m : Mshr) : boolean;
begin
  return !mshrs[m].superseded & mshrs[m].has_way & masks[mshrs[m].part][mshrs[m].way];
end;

function fill_needs_wbb(m : Mshr) : boolean;
begin
  return mshrs[m].dirty & (!installs(m) | mshrs[m].dirty_mark);
end;

function can_fill(m : Mshr) : boolean;
begin
  if mshrs[m].state != M_READY then return false; endif;
  if mshrs[m].victim then
    if mshrs[m].victim_dirty then return false; endif;
  endif;
  return !fill_needs_wbb(m) | !wbb.valid;
end;

function drained() : boolean;
begin
  return (forall m : Mshr do
            mshrs[m].state = M_FREE |
            (!(mshrs[m].victim & mshrs[m].victim_mark)
             & !mshrs[m].dirty_mark
            )
          end)
         & !(wbb.valid & wbb.mark);
end;

function can_walk() : boolean;
begin
  return maint = MT_WALK & (!wbb.valid | !(exists w : Way do tags[w].state = T_DIRTY end));
end;

function can_finish() : boolean;
begin
  return maint = MT_DRAIN & drained();
end;

function internal_enabled() : boolean;
begin
  return (exists i : ReqIdx do can_dispatch(i) | can_release(i) end)
       | (exists m : Mshr do can_issue_read(m) | read_chan[m].valid | can_evict_victim(m) | can_fill(m) end)
       | wbb.valid | can_walk() | can_finish()
       ;
end;

function all_idle() : boolean;
begin
  return num_reqs = 0 & !wbb.valid & (maint = MT_IDLE | maint = MT_DONE)
       & (forall m : Mshr do mshrs[m].state = M_FREE end);
end;

-- writes are bounded over the whole run to keep versions finite
function write_budget() : boolean;
var n : 0..NUM_LINES * MAX_VERSION + NUM_REQS;
begin
  n := 0;
  for l : Line do n := n + latest[l]; end;
  for i : ReqIdx do
    if i < num_reqs then
      if reqs[i].write then n := n + 1; endif;
    endif;
  end;
  return n < MAX_WRITES;
end;

-- dirty copies that hold the latest version of a line
function owners_of_latest(l : Line) : 0..NUM_WAYS + 2 * NUM_MSHRS + 1;
var n : 0..NUM_WAYS + 2 * NUM_MSHRS + 1;
begin
  n := 0;
  if wbb.valid then
    if wbb.line = l & wbb.data = latest[l] then n := n + 1; endif;
  endif;
  for w : Way do
    if tags[w].state = T_DIRTY then
      if tags[w].tag = l & tags[w].slot = latest[l] then n := n + 1; endif;
    endif;
  end;
  for m : Mshr do
    if mshrs[m].state = M_READY then
      if mshrs[m].dirty then
        if mshrs[m].line = l & mshrs[m].buffer = latest[l] then n := n + 1; endif;
      endif;
    endif;
    if mshrs[m].state != M_FREE then
      if mshrs[m].victim then
        if mshrs[m].victim_dirty & mshrs[m].victim_line = l then
          if tags[mshrs[m].way].slot = latest[l] then n := n + 1; endif;
        endif;
      endif;
    endif;
  end;
  return n;
end;

-- =============================================================================
-- start state
-- =============================================================================

startstate
begin
  for w : Way do clear_way(w); end;
  for m : Mshr do clear_mshr(m); read_chan[m].valid := false; undefine read_chan[m].line; end;
  for i : ReqIdx do undefine reqs[i]; end;
  num_reqs := 0;
  undefine wbb;
  wbb.valid := false;
  for l : Line do memory[l] := 0; latest[l] := 0; acked[l] := 0; undefine clean_floor[l]; end;
  -- partition 0 owns both ways, partition 1 shares way 1
  masks[0][0] := true;
  masks[0][1] := true;
  masks[1][0] := false;
  masks[1][1] := true;
  mask_done := false;
  maint := MT_IDLE;
end;

-- =============================================================================
-- environment
-- =============================================================================

-- partition 1 only reads. A request that is dispatchable at acceptance is looked
-- up at once, because a later dispatch only weakens its read check.
ruleset w : boolean; l : Line; p : Part do
  rule "accept request"
    num_reqs < NUM_REQS & (!w | (p = 0 & write_budget()))
  ==>
  var i : ReqIdx;
  begin
    i := num_reqs;
    reqs[i].write := w;
    reqs[i].line := l;
    reqs[i].part := p;
    reqs[i].state := R_NEW;
    undefine reqs[i].mshr;
    if w then undefine reqs[i].min_ver; else reqs[i].min_ver := acked[l]; endif;
    num_reqs := num_reqs + 1;
    if can_dispatch(i) then lookup(i); endif;
  end;
end;

-- way 1 leaves partition 0, or partition 1 loses every way
ruleset p : Part do
  rule "mask commit"
    !mask_done
  ==>
  begin
    masks[p][1] := false;
    mask_done := true;
  end;
end;

rule "clean start"
  maint = MT_IDLE
==>
begin
  maint := MT_WALK;
  for l : Line do clean_floor[l] := acked[l]; end;
end;

-- =============================================================================
-- bank, miss handling and memory
-- =============================================================================

ruleset i : ReqIdx do
  rule "dispatch lookup"
    can_dispatch(i)
  ==>
  begin
    lookup(i);
  end;

  rule "released data movement"
    can_release(i)
  ==>
  begin
    data_movement(i);
  end;
end;

ruleset m : Mshr do
  rule "issue memory read"
    can_issue_read(m)
  ==>
  begin
    mshrs[m].state := M_READ;
    read_chan[m].valid := true;
    read_chan[m].line := mshrs[m].line;
  end;

  rule "memory read response"
    read_chan[m].valid
  ==>
  begin
    if mshrs[m].state != M_READ then error "unexpected read response"; endif;
    if mshrs[m].line != read_chan[m].line then error "read response for another line"; endif;
    mshrs[m].buffer := memory[mshrs[m].line];
    mshrs[m].state := M_READY;
    read_chan[m].valid := false;
    undefine read_chan[m].line;
    if mshrs[m].write then merge_buffer(m); endif;
  end;

  rule "victim to write-back buffer"
    can_evict_victim(m)
  ==>
  begin
    if mshrs[m].victim_dirty then
      wbb.valid := true;
      wbb.line := mshrs[m].victim_line;
      wbb.full := true;
      wbb.data := tags[mshrs[m].way].slot;
      undefine wbb.base;
      wbb.mark := mshrs[m].victim_mark;
    endif;
    mshrs[m].victim := false;
    undefine mshrs[m].victim_line;
    undefine mshrs[m].victim_dirty;
    undefine mshrs[m].victim_mark;
  end;

  rule "fill"
    can_fill(m)
  ==>
  begin
    if mshrs[m].victim then
      -- clean victim dropped
      mshrs[m].victim := false;
      undefine mshrs[m].victim_line;
      undefine mshrs[m].victim_dirty;
      undefine mshrs[m].victim_mark;
    endif;
    if fill_needs_wbb(m) then
      wbb.valid := true;
      wbb.line := mshrs[m].line;
      wbb.full := true;
      wbb.data := mshrs[m].buffer;
      undefine wbb.base;
      wbb.mark := mshrs[m].dirty_mark;
      mshrs[m].dirty := false;
    endif;
    if mshrs[m].has_way then
      if installs(m) then
        tags[mshrs[m].way].state := mshrs[m].dirty ? T_DIRTY : T_CLEAN;
        tags[mshrs[m].way].slot := mshrs[m].buffer;
      else
        clear_way(mshrs[m].way);
      endif;
    endif;
    -- answer targets, release waiters
    for k : ReqIdx do
      for i : ReqIdx do
        if i < num_reqs then
          if reqs[i].state = R_TARGET then
            if reqs[i].mshr = m then
              if reqs[i].write then answer_write(i, mshrs[m].buffer); else answer_read(i, mshrs[m].buffer); endif;
            endif;
          endif;
        endif;
      end;
    end;
    for i : ReqIdx do
      if i < num_reqs then
        if reqs[i].state = R_WAIT then
          if reqs[i].mshr = m then
            reqs[i].state := R_RELEASED;
            undefine reqs[i].mshr;
          endif;
        endif;
      endif;
    end;
    clear_mshr(m);
  end;
end;

rule "memory write and B"
  wbb.valid
==>
var l : Line;
begin
  l := wbb.line;
  if wbb.full then
    if wbb.data < memory[l] then
      error "ownership: memory gets an older version after a newer one";
    endif;
    memory[l] := wbb.data;
  else
    if memory[l] != wbb.base then
      error "data: partial write merged in memory over a stale line";
    endif;
    memory[l] := wbb.data;
  endif;
  for m : Mshr do
    if mshrs[m].state = M_WAIT_WBB & mshrs[m].line = l then mshrs[m].state := M_NEED_READ; endif;
  end;
  undefine wbb;
  wbb.valid := false;
end;

-- =============================================================================
-- clean of the whole cache
-- =============================================================================

rule "walk set op"
  can_walk()
==>
var found : boolean;
begin
  found := false;
  for w : Way do
    if !found & tags[w].state = T_DIRTY then
      found := true;
      wbb.valid := true;
      wbb.line := tags[w].tag;
      wbb.full := true;
      wbb.data := tags[w].slot;
      undefine wbb.base;
      wbb.mark := false;
      tags[w].state := T_CLEAN;
    endif;
  end;
  if !found then
    -- set op found no dirty way, the walk ends
    maint := MT_DRAIN;
    for m : Mshr do
      if mshrs[m].state != M_FREE then
        if mshrs[m].victim then
          if mshrs[m].victim_dirty then mshrs[m].victim_mark := true; endif;
        endif;
        if mshrs[m].dirty then mshrs[m].dirty_mark := true; endif;
      endif;
    end;
    if wbb.valid then wbb.mark := true; endif;
  endif;
end;

rule "clean complete"
  can_finish()
==>
begin
  for l : Line do
    if memory[l] < clean_floor[l] then
      error "data: clean completed before an acknowledged write reached memory";
    endif;
  end;
  maint := MT_DONE;
  for l : Line do undefine clean_floor[l]; end;
end;

-- =============================================================================
-- properties
-- =============================================================================

invariant "installed copies hold the latest version"
  forall w : Way do
    (tags[w].state = T_CLEAN | tags[w].state = T_DIRTY) -> tags[w].slot = latest[tags[w].tag]
  end;

invariant "latest version never lost"
  forall l : Line do
    memory[l] = latest[l] | owners_of_latest(l) >= 1
  end;

invariant "one dirty owner of the latest version"
  forall l : Line do
    owners_of_latest(l) <= 1
  end;

-- a superseded MSHR that holds no write data may still read memory, its targets overlap the write
invariant "no installing memory read of a line in the write-back buffer"
  forall m : Mshr do
    (read_chan[m].valid & !mshrs[m].superseded) -> !wbb_has(read_chan[m].line)
  end;

invariant "quiescence means nothing outstanding"
  !internal_enabled() -> all_idle();

