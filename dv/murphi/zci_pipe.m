-- Zander-CI tracker and filter pipeline model
--
-- To see the victim race with no victim compare, set FIX_VICTIM_ACTIVE and
-- FIX_VICTIM_ALLOC to false. Set only FIX_VICTIM_ACTIVE to false for the case
-- where the victim line's ReadShared or ReadUnique is already in the lookup
-- pipeline when the victim is chosen, and only FIX_VICTIM_ALLOC to false for
-- the case where it is allocated in the decision cycle. Set FIX_BYPASS_UNLINK
-- to false to see a bypassing WriteBack take the tail mark with it when it
-- retires.
--
-- Run with symmetry reduction, the default. Without it the liveness pass
-- takes longer than five minutes.

const
  FIX_VICTIM_ACTIVE : true;
  FIX_VICTIM_ALLOC  : true;
  FIX_BYPASS_UNLINK : true;
  NUM_TRK           : 3;
  EVICT_TRK         : 2;

type
  trk_idx_t : 0..NUM_TRK-1;
  req_idx_t : 0..1;
  master_t  : scalarset(2);
  line_t    : scalarset(3);
  way_t   : 0..1;
  stage_t : 1..3;

  line_state_t : enum { I, S, E, M };

  kind_t : enum { K_READ_SHARED, K_READ_UNIQUE, K_WRITE_BACK, K_EVICT };
  op_t   : enum { OP_NONE, OP_READ_SHARED, OP_READ_UNIQUE, OP_WRITE_BACK, OP_STORE };

  phase_t : enum {
    T_IDLE,
    T_WAIT,
    T_LOOKUP_REQ,
    T_LOOKUP,
    T_SNOOP,
    T_WB_WAIT,
    T_MEM_READ,
    T_UPDATE,
    T_MEM_WRITE,
    T_DONE
  };

  entry_t : record
    tag          : line_t;
    presence     : array [master_t] of boolean;
    owner_unique : boolean;
  end;

  trk_t : record
    phase       : phase_t;
    kind        : kind_t;
    master      : master_t;
    line        : line_t;
    has_pred    : boolean;
    pred        : trk_idx_t;
    tail        : boolean;
    way         : way_t;
    presence    : array [master_t] of boolean;
    kept        : array [master_t] of boolean;
    have        : boolean;
    fresh       : boolean;
    pass_dirty  : boolean;
    wait_master : master_t;
    bypass      : boolean;
    tag_write   : boolean;
    released    : boolean;
  end;

  lkp_t : record
    valid : boolean;
    trk   : trk_idx_t;
    stale : boolean;
    mask  : array [way_t] of boolean;
  end;

  mem_wr_t : record
    valid : boolean;
    fresh : boolean;
  end;

var
  cache      : array [master_t] of array [line_t] of line_state_t;
  busy       : array [master_t] of boolean;
  wb_busy    : array [master_t] of boolean;
  wb_line    : array [master_t] of line_t;
  trk        : array [trk_idx_t] of trk_t;
  lkp        : array [stage_t] of lkp_t;
  way        : array [way_t] of entry_t;
  lock_valid : array [way_t] of boolean;
  lock_trk   : array [way_t] of trk_idx_t;
  mru        : way_t;
  mem        : array [line_t] of boolean;
  mem_wr     : array [trk_idx_t] of mem_wr_t;
  mem_rd     : array [trk_idx_t] of boolean;

-- Check an entry
function entry_valid(w : way_t) : boolean;
begin
  return exists m : master_t do way[w].presence[m] endexists;
end;

function active(t : trk_idx_t) : boolean;
begin
  return trk[t].phase != T_IDLE;
end;

-- Find the tail of a line, NUM_TRK when none
function tail_of(l : line_t) : 0..NUM_TRK;
begin
  for t : trk_idx_t do
    if active(t) then
      if trk[t].line = l & trk[t].tail then return t; endif;
    endif;
  endfor;
  return NUM_TRK;
end;

procedure trk_clear(t : trk_idx_t);
begin
  undefine trk[t];
  trk[t].phase := T_IDLE;
end;

-- Link behind the tail
procedure cam_insert(t : trk_idx_t; l : line_t; prev : 0..NUM_TRK);
begin
  trk[t].line := l;
  trk[t].tail := true;
  trk[t].released := false;
  trk[t].tag_write := false;
  if prev = NUM_TRK then
    trk[t].has_pred := false;
    undefine trk[t].pred;
  else
    trk[t].has_pred := true;
    trk[t].pred := prev;
    trk[prev].tail := false;
  endif;
end;

-- Release the line
procedure release(t : trk_idx_t);
begin
  trk[t].released := true;
  for s : trk_idx_t do
    if active(s) & s != t then
      if trk[s].has_pred then
        if trk[s].pred = t then
          trk[s].has_pred := false;
          undefine trk[s].pred;
        endif;
      endif;
    endif;
  endfor;
end;

procedure retire(t : trk_idx_t);
begin
  if trk[t].kind = K_WRITE_BACK then
    wb_busy[trk[t].master] := false;
    undefine wb_line[trk[t].master];
  endif;
  if trk[t].kind != K_EVICT then busy[trk[t].master] := false; endif;
  trk_clear(t);
end;

-- Drop the fields a finished tracker no longer needs
procedure finish(t : trk_idx_t);
begin
  undefine trk[t].way;
  undefine trk[t].presence;
  undefine trk[t].kept;
  undefine trk[t].have;
  undefine trk[t].fresh;
  undefine trk[t].pass_dirty;
  undefine trk[t].wait_master;
  trk[t].phase := T_DONE;
end;

-- Retire when nothing is in flight
procedure try_retire(t : trk_idx_t);
begin
  if trk[t].released & !mem_wr[t].valid & !mem_rd[t] & !trk[t].tag_write then
    retire(t);
  endif;
end;

procedure unlock(t : trk_idx_t);
begin
  for w : way_t do
    if lock_valid[w] then
      if lock_trk[w] = t then
        lock_valid[w] := false;
        undefine lock_trk[w];
      endif;
    endif;
  endfor;
end;

procedure lock(t : trk_idx_t; w : way_t);
begin
  assert !lock_valid[w] "way locked by two trackers";
  lock_valid[w] := true;
  lock_trk[w] := t;
  trk[t].way := w;
end;

procedure mem_write(t : trk_idx_t; fresh : boolean);
begin
  assert !mem_wr[t].valid "second memory write from one tracker";
  mem_wr[t].valid := true;
  mem_wr[t].fresh := fresh;
end;

-- Age every other copy on a store
procedure store(m : master_t; l : line_t);
begin
  cache[m][l] := M;
  mem[l] := false;
  for t : trk_idx_t do
    if active(t) then
      if trk[t].line = l then
        if mem_wr[t].valid then mem_wr[t].fresh := false; endif;
        if trk[t].phase != T_WAIT & trk[t].phase != T_LOOKUP_REQ & trk[t].phase != T_LOOKUP then
          if trk[t].have then trk[t].fresh := false; endif;
        endif;
      endif;
    endif;
  endfor;
end;

-- Check for a pending WriteBack
function wb_pending(m : master_t; l : line_t) : boolean;
begin
  if wb_busy[m] then return wb_line[m] = l; endif;
  return false;
end;

-- Unlink from the chain
procedure unlink(t : trk_idx_t);
begin
  for s : trk_idx_t do
    if active(s) & s != t then
      if trk[s].has_pred then
        if trk[s].pred = t then
          trk[s].has_pred := trk[t].has_pred;
          if trk[t].has_pred then trk[s].pred := trk[t].pred; else undefine trk[s].pred; endif;
        endif;
      endif;
    endif;
  endfor;
  if trk[t].tail & trk[t].has_pred then
    trk[trk[t].pred].tail := true;
  endif;
  trk[t].tail := false;
  trk[t].has_pred := false;
  undefine trk[t].pred;
end;

procedure start_bypass(m : master_t; l : line_t);
var waited : boolean;
begin
  waited := false;
  for s : trk_idx_t do
    if active(s) then
      if trk[s].phase = T_WB_WAIT & trk[s].line = l & trk[s].wait_master = m then waited := true; endif;
    endif;
  endfor;
  if !waited then return; endif;
  for t : trk_idx_t do
    if active(t) then
      if trk[t].kind = K_WRITE_BACK & trk[t].master = m & trk[t].line = l & trk[t].phase = T_WAIT then
        if FIX_BYPASS_UNLINK then unlink(t); endif;
        trk[t].bypass := true;
        mem_write(t, true);
        trk[t].phase := T_MEM_WRITE;
      endif;
    endif;
  endfor;
end;

-- Continue after snoops
procedure proceed(t : trk_idx_t);
begin
  if trk[t].kind = K_EVICT then
    finish(t);
    if !mem_wr[t].valid then release(t); endif;
    try_retire(t);
  elsif trk[t].have then
    trk[t].phase := T_UPDATE;
  else
    mem_rd[t] := true;
    trk[t].phase := T_MEM_READ;
  endif;
end;

-- Complete the snoops of a tracker
procedure snoop_done(t : trk_idx_t);
var l       : line_t;
    waiting : boolean;
begin
  l := trk[t].line;
  waiting := false;
  for m : master_t do
    trk[t].kept[m] := false;
    if trk[t].presence[m] & (trk[t].kind = K_EVICT | m != trk[t].master) then
      if wb_pending(m, l) then
        waiting := true;
        trk[t].wait_master := m;
      else
        switch cache[m][l]
          case M:
            trk[t].have := true;
            trk[t].fresh := true;
            trk[t].pass_dirty := true;
            if trk[t].kind = K_READ_SHARED then
              cache[m][l] := S;
              trk[t].kept[m] := true;
              mem_write(t, true);
            elsif trk[t].kind = K_EVICT then
              cache[m][l] := I;
              mem_write(t, true);
            else
              cache[m][l] := I;
            endif;
          case E, S:
            if trk[t].kind = K_READ_SHARED then
              cache[m][l] := S;
              trk[t].kept[m] := true;
            else
              cache[m][l] := I;
            endif;
        else
        endswitch;
      endif;
    endif;
  endfor;
  if waiting then
    trk[t].phase := T_WB_WAIT;
    start_bypass(trk[t].wait_master, l);
  else
    proceed(t);
  endif;
end;

-- Land a memory write
procedure write_done(t : trk_idx_t);
var l : line_t;
begin
  l := trk[t].line;
  mem[l] := mem_wr[t].fresh;
  undefine mem_wr[t];
  mem_wr[t].valid := false;
  if trk[t].kind = K_WRITE_BACK & trk[t].phase = T_MEM_WRITE then
    if trk[t].bypass then
      for s : trk_idx_t do
        if active(s) then
          if trk[s].phase = T_WB_WAIT & trk[s].line = l & trk[s].wait_master = trk[t].master then
            proceed(s);
          endif;
        endif;
      endfor;
      release(t);
      finish(t);
      try_retire(t);
    else
      trk[t].phase := T_UPDATE;
    endif;
  elsif trk[t].phase = T_DONE then
    -- Release once the own writes have their B
    if !trk[t].released then release(t); endif;
    try_retire(t);
  endif;
end;

-- Respond to the requester
procedure respond(t : trk_idx_t);
var m     : master_t;
    l     : line_t;
    other : boolean;
begin
  m := trk[t].master;
  l := trk[t].line;
  if trk[t].kind = K_READ_SHARED | trk[t].kind = K_READ_UNIQUE then
    assert trk[t].fresh "read returned data older than the latest store";
    other := false;
    for q : master_t do
      if q != m & cache[q][l] != I then other := true; endif;
    endfor;
    if trk[t].kind = K_READ_UNIQUE then
      if trk[t].pass_dirty then cache[m][l] := M; else cache[m][l] := E; endif;
    elsif other then
      cache[m][l] := S;
    else
      cache[m][l] := E;
    endif;
  endif;
  if !mem_wr[t].valid then release(t); endif;
  finish(t);
  try_retire(t);
end;

-- Write one filter update
procedure write_update(t : trk_idx_t);
var w   : way_t;
    any : boolean;
begin
  w := trk[t].way;
  if trk[t].tag_write then
    -- Write the new tag at once. The entry has no holder yet, so it reads as
    -- free, and only the lock keeps the way.
    way[w].tag := trk[t].line;
    for q : master_t do way[w].presence[q] := false; endfor;
    way[w].owner_unique := false;
    trk[t].tag_write := false;
  else
    way[w].tag := trk[t].line;
    if trk[t].kind = K_WRITE_BACK then
      way[w].presence[trk[t].master] := false;
      if !entry_valid(w) then
        way[w].owner_unique := false;
        undefine way[w].tag;
      endif;
    else
      any := false;
      for q : master_t do
        if trk[t].kind = K_READ_UNIQUE | q = trk[t].master then
          way[w].presence[q] := q = trk[t].master;
        else
          way[w].presence[q] := trk[t].kept[q];
          any := any | trk[t].kept[q];
        endif;
      endfor;
      way[w].owner_unique := !any;
      mru := w;
    endif;
    unlock(t);
    respond(t);
  endif;
  for s : stage_t do
    if lkp[s].valid & s < 3 then lkp[s].stale := true; endif;
  endfor;
end;

-- Decide on a lookup answer
procedure decide(t : trk_idx_t; stale : boolean; mask0 : boolean; mask1 : boolean;
                 alloc : boolean; alloc_line : line_t);
var l          : line_t;
    hit        : boolean;
    hit_way    : way_t;
    free       : boolean;
    free_way   : way_t;
    victim     : boolean;
    victim_way : way_t;
    mask       : array [way_t] of boolean;
    usable     : array [way_t] of boolean;
    any        : boolean;
    prev       : 0..NUM_TRK;
begin
  l := trk[t].line;
  mask[0] := mask0;
  mask[1] := mask1;
  if stale then
    trk[t].phase := T_LOOKUP_REQ;
    return;
  endif;

  -- Rebuild the answer. The array has not changed since the read unless the
  -- answer is stale.
  hit := false;
  free := false;
  for w : way_t do
    if entry_valid(w) then
      if way[w].tag = l then hit := true; hit_way := w; endif;
    endif;
  endfor;
  for w : way_t do
    if !free & !entry_valid(w) & !mask[w] then free := true; free_way := w; endif;
  endfor;
  victim := false;
  if !free then
    for w : way_t do
      usable[w] := !mask[w];
    endfor;
    if usable[1 - mru] then victim := true; victim_way := 1 - mru;
    elsif usable[mru] then victim := true; victim_way := mru;
    endif;
  endif;

  if trk[t].kind = K_WRITE_BACK then
    assert hit "WriteBack missed the filter";
    lock(t, hit_way);
    mem_write(t, true);
    trk[t].phase := T_MEM_WRITE;
    return;
  endif;

  trk[t].have := false;
  trk[t].pass_dirty := false;
  if hit then
    lock(t, hit_way);
    any := false;
    for q : master_t do
      trk[t].presence[q] := way[hit_way].presence[q];
      trk[t].kept[q] := false;
      if q != trk[t].master & way[hit_way].presence[q] then any := true; endif;
    endfor;
    if any then
      trk[t].phase := T_SNOOP;
    else
      mem_rd[t] := true;
      trk[t].phase := T_MEM_READ;
    endif;
    return;
  endif;

  -- Take a free way or a victim
  if free then
    if lock_valid[free_way] then
      trk[t].phase := T_LOOKUP_REQ;
      return;
    endif;
    lock(t, free_way);
  elsif victim then
    for w : way_t do
      usable[w] := !mask[w] & !lock_valid[w] & entry_valid(w);
      if FIX_VICTIM_ACTIVE & usable[w] then
        for s : trk_idx_t do
          if active(s) then
            if trk[s].line = way[w].tag then usable[w] := false; endif;
          endif;
        endfor;
      endif;
      if FIX_VICTIM_ALLOC & usable[w] then
        if alloc & alloc_line = way[w].tag then usable[w] := false; endif;
      endif;
    endfor;
    if !usable[victim_way] then
      if (FIX_VICTIM_ACTIVE | FIX_VICTIM_ALLOC) & usable[1 - victim_way] then
        victim_way := 1 - victim_way;
      else
        trk[t].phase := T_LOOKUP_REQ;
        return;
      endif;
    endif;
    if active(EVICT_TRK) then
      trk[t].phase := T_LOOKUP_REQ;
      return;
    endif;

    -- Allocate the eviction tracker
    prev := tail_of(way[victim_way].tag);
    trk_clear(EVICT_TRK);
    trk[EVICT_TRK].phase := T_SNOOP;
    trk[EVICT_TRK].kind := K_EVICT;
    cam_insert(EVICT_TRK, way[victim_way].tag, prev);
    if trk[EVICT_TRK].has_pred then trk[EVICT_TRK].phase := T_WAIT; endif;
    trk[EVICT_TRK].have := false;
    trk[EVICT_TRK].pass_dirty := false;
    trk[EVICT_TRK].bypass := false;
    for q : master_t do
      trk[EVICT_TRK].presence[q] := way[victim_way].presence[q];
      trk[EVICT_TRK].kept[q] := false;
    endfor;
    lock(t, victim_way);
    trk[t].tag_write := true;
  else
    trk[t].phase := T_LOOKUP_REQ;
    return;
  endif;
  for q : master_t do
    trk[t].presence[q] := false;
    trk[t].kept[q] := false;
  endfor;
  mem_rd[t] := true;
  trk[t].phase := T_MEM_READ;
end;

startstate
begin
  for m : master_t do
    for l : line_t do cache[m][l] := I; endfor;
    busy[m] := false;
    wb_busy[m] := false;
    undefine wb_line[m];
  endfor;
  for t : trk_idx_t do
    trk_clear(t);
    undefine mem_wr[t];
    mem_wr[t].valid := false;
    mem_rd[t] := false;
  endfor;
  for s : stage_t do
    undefine lkp[s];
    lkp[s].valid := false;
  endfor;
  -- Start with every way free
  for w : way_t do
    undefine way[w].tag;
    for m : master_t do way[w].presence[m] := false; endfor;
    way[w].owner_unique := false;
    lock_valid[w] := false;
    undefine lock_trk[w];
  endfor;
  mru := 0;
  for l : line_t do mem[l] := true; endfor;
end;

-- Run one clock cycle

ruleset event : 0..3*NUM_TRK; m : master_t; l : line_t; op : op_t do
  rule "clock"
    -- Pick one snoop, memory read or memory write completion
    (event = 3*NUM_TRK
     | (event < NUM_TRK & trk[event % NUM_TRK].phase = T_SNOOP)
     | (event >= NUM_TRK & event < 2*NUM_TRK & mem_rd[event % NUM_TRK])
     | (event >= 2*NUM_TRK & event < 3*NUM_TRK & mem_wr[event % NUM_TRK].valid))
    -- Pick a request or store
    & (op = OP_READ_SHARED -> (!busy[m] & cache[m][l] = I))
    & (op = OP_READ_UNIQUE -> (!busy[m] & cache[m][l] = I))
    & (op = OP_WRITE_BACK -> (!busy[m] & cache[m][l] = M))
    & (op = OP_STORE -> (cache[m][l] = E | cache[m][l] = M))
  ==>
  var t        : trk_idx_t;
      updated  : boolean;
      granted  : boolean;
      alloc    : boolean;
      free_trk : 0..NUM_TRK;
      prev     : 0..NUM_TRK;
      eligible : array [trk_idx_t] of boolean;
  begin
    -- Sample registered state
    alloc := op = OP_READ_SHARED | op = OP_READ_UNIQUE | op = OP_WRITE_BACK;
    free_trk := NUM_TRK;
    for t2 : req_idx_t do
      if free_trk = NUM_TRK & !active(t2) then free_trk := t2; endif;
    endfor;
    alloc := alloc & free_trk != NUM_TRK;
    prev := NUM_TRK;
    if alloc then prev := tail_of(l); endif;
    for t2 : trk_idx_t do
      eligible[t2] := false;
      if active(t2) then
        eligible[t2] := trk[t2].tag_write | trk[t2].phase = T_UPDATE;
      endif;
    endfor;

    -- Apply the master side
    if op = OP_STORE then
      store(m, l);
    elsif op = OP_WRITE_BACK & alloc then
      cache[m][l] := I;
      wb_busy[m] := true;
      wb_line[m] := l;
    endif;

    -- Complete a snoop or memory access
    if event < NUM_TRK then
      snoop_done(event % NUM_TRK);
    elsif event < 2*NUM_TRK then
      t := event % NUM_TRK;
      mem_rd[t] := false;
      trk[t].have := true;
      trk[t].fresh := mem[trk[t].line];
      trk[t].phase := T_UPDATE;
    elsif event < 3*NUM_TRK then
      write_done(event % NUM_TRK);
    endif;

    -- Answer the lookup from three cycles ago. The decision sees the array
    -- before this cycle's update write, which the stale flag does not cover.
    if lkp[3].valid then
      decide(lkp[3].trk, lkp[3].stale, lkp[3].mask[0], lkp[3].mask[1], alloc, l);
    endif;

    -- Write one update, tag writes first
    updated := false;
    for t2 : trk_idx_t do
      if !updated & eligible[t2] & active(t2) then
        if trk[t2].tag_write then updated := true; write_update(t2); endif;
      endif;
    endfor;
    for t2 : trk_idx_t do
      if !updated & eligible[t2] & active(t2) then
        if trk[t2].phase = T_UPDATE then updated := true; write_update(t2); endif;
      endif;
    endfor;

    -- Advance the lookup pipeline
    lkp[3] := lkp[2];
    lkp[2] := lkp[1];
    undefine lkp[1];
    lkp[1].valid := false;
    if !updated then
      granted := false;
      for t2 : trk_idx_t do
        if !granted & active(t2) then
          if trk[t2].phase = T_LOOKUP_REQ then
            granted := true;
            trk[t2].phase := T_LOOKUP;
            lkp[1].valid := true;
            lkp[1].trk := t2;
            lkp[1].stale := false;
            for w : way_t do lkp[1].mask[w] := lock_valid[w]; endfor;
          endif;
        endif;
      endfor;
    endif;

    -- Start chained trackers
    for t2 : trk_idx_t do
      if active(t2) then
        if trk[t2].phase = T_WAIT & !trk[t2].has_pred & !trk[t2].bypass then
          if trk[t2].kind = K_EVICT then
            trk[t2].phase := T_SNOOP;
          else
            trk[t2].phase := T_LOOKUP_REQ;
          endif;
        endif;
      endif;
    endfor;

    -- Allocate and compare the CAM
    if alloc then
      if prev != NUM_TRK then
        if !active(prev) then
          prev := NUM_TRK;
        elsif trk[prev].line != l then
          prev := NUM_TRK;
        elsif trk[prev].bypass & !trk[prev].tail then
          -- Follow a tail that unlinked in this cycle
          prev := tail_of(l);
        endif;
      endif;
      trk_clear(free_trk);
      trk[free_trk].master := m;
      busy[m] := true;
      switch op
        case OP_READ_SHARED : trk[free_trk].kind := K_READ_SHARED;
        case OP_READ_UNIQUE : trk[free_trk].kind := K_READ_UNIQUE;
      else
        trk[free_trk].kind := K_WRITE_BACK;
      endswitch;
      trk[free_trk].bypass := false;
      cam_insert(free_trk, l, prev);
      if trk[free_trk].has_pred then
        if trk[prev].released then
          trk[free_trk].has_pred := false;
          undefine trk[free_trk].pred;
        endif;
      endif;
      if trk[free_trk].has_pred then
        trk[free_trk].phase := T_WAIT;
      else
        trk[free_trk].phase := T_LOOKUP_REQ;
      endif;

      -- Bypass when the write-pending CR came first
      if op = OP_WRITE_BACK & trk[free_trk].has_pred then
        start_bypass(m, l);
      endif;
    endif;
  end;
endruleset;

-- Checks

invariant "single writer"
  forall l : line_t do forall m : master_t do
    (cache[m][l] = E | cache[m][l] = M)
    -> forall q : master_t do q = m | cache[q][l] = I endforall
  endforall endforall;

invariant "filter or eviction tracker covers every valid copy"
  forall l : line_t do forall m : master_t do
    cache[m][l] != I ->
      (exists w : way_t do entry_valid(w) & way[w].tag = l & way[w].presence[m] endexists
       | (trk[EVICT_TRK].phase != T_IDLE & trk[EVICT_TRK].phase != T_DONE & trk[EVICT_TRK].line = l & trk[EVICT_TRK].presence[m]))
  endforall endforall;

invariant "at most one tail per line"
  forall a : trk_idx_t do forall b : trk_idx_t do
    (a != b & active(a) & active(b)) ->
      !(trk[a].line = trk[b].line & trk[a].tail & trk[b].tail)
  endforall endforall;

invariant "one valid entry per line"
  (entry_valid(0) & entry_valid(1)) -> way[0].tag != way[1].tag;

invariant "memory is current when no copy is dirty"
  forall l : line_t do
    ((forall m : master_t do cache[m][l] != M endforall)
     & (forall t : trk_idx_t do !active(t) endforall))
    -> mem[l]
  endforall;

cover "stale lookup answer"
  lkp[3].valid & lkp[3].stale;

cover "eviction tracker snoops a dirty copy"
  trk[EVICT_TRK].phase = T_SNOOP
  & exists m : master_t do
      trk[EVICT_TRK].presence[m] & cache[m][trk[EVICT_TRK].line] = M
    endexists;

cover "eviction tracker waits for a bypassing WriteBack"
  trk[EVICT_TRK].phase = T_WB_WAIT;

cover "request chained behind the eviction tracker"
  exists t : req_idx_t do trk[t].phase = T_WAIT & trk[t].has_pred & trk[t].pred = EVICT_TRK endexists;

liveness "every tracker retires"
  forall t : trk_idx_t do !active(t) endforall;
