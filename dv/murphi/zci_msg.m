-- Zander-CI message model
--
-- To see release on RACK alone fail, set FIX_RELEASE_ON_B to false. A
-- coherent read or CleanUnique then releases its line on RACK
-- while its own memory write has no B, and a later read of memory returns
-- the old data.
--
-- To see a quarantined port's WriteBack overwrite newer data, set
-- FIX_DROP_QUARANTINED_WB to false.
--
-- To see a CleanShared from an owner that stays unique lose the owner-unique
-- bit, so that its later store is not poisoned when it stops answering, set
-- FIX_CLEAN_SHARED_OWNER to false.

const
  FIX_RELEASE_ON_B        : true;
  FIX_DROP_QUARANTINED_WB : true;
  FIX_CLEAN_SHARED_OWNER  : true;
  ALLOW_FAULT             : true;

type
  agent_t : 0..2;
  ace_t   : 0..1;

  -- Data is tracked by age, not value: 0 is the latest store in
  -- serialization order, 1 is one store behind and 2 is anything older
  age_t   : 0..2;

  cache_t : enum { CI, SC, SD, UC, UD };

  txn_t : enum {
    NONE,
    READ_SHARED, READ_CLEAN, READ_UNIQUE, CLEAN_UNIQUE, MAKE_UNIQUE,
    READ_ONCE, WRITE_UNIQUE, WRITE_LINE_UNIQUE,
    WRITE_BACK, WRITE_CLEAN, EVICT,
    CLEAN_SHARED, CLEAN_INVALID, MAKE_INVALID
  };

  snp_t : enum {
    SNP_READ_ONCE, SNP_READ_SHARED, SNP_READ_CLEAN, SNP_READ_UNIQUE,
    SNP_CLEAN_INVALID, SNP_MAKE_INVALID, SNP_CLEAN_SHARED
  };

  phase_t : enum {
    P_IDLE,
    P_CHAIN,
    P_SNOOP,
    P_WB_WAIT,
    P_READ,
    P_WRITE,
    P_RESP,
    P_ACK
  };

  master_t : record
    cache   : cache_t;
    age     : age_t;
    pending : txn_t;
    aw      : boolean;
    ack_due : boolean;
    reissue : boolean;
    dead    : boolean;
    wb_age  : age_t;
  end;

  ac_t : record
    valid : boolean;
    snp   : snp_t;
  end;

  cr_t : record
    valid         : boolean;
    data_transfer : boolean;
    pass_dirty    : boolean;
    is_shared     : boolean;
    was_unique    : boolean;
    write_pending : boolean;
    age           : age_t;
  end;

  trk_t : record
    phase        : phase_t;
    txn          : txn_t;
    targets      : array [ace_t] of boolean;
    kept         : array [ace_t] of boolean;
    pass_dirty   : boolean;
    unique_kept  : boolean;
    have         : boolean;
    data_age     : age_t;
    waiting      : boolean;
    wait_port    : ace_t;
    wb_done      : boolean;
    wb_clean     : boolean;
    err          : boolean;
    stores_since : age_t;
    bypass       : boolean;
    released     : boolean;
    acked        : boolean;
    wb_age       : age_t;
  end;

  mem_wr_t : record
    valid   : boolean;
    age     : age_t;
    partial : boolean;
  end;

var
  master       : array [ace_t] of master_t;
  ac           : array [ace_t] of ac_t;
  cr           : array [ace_t] of cr_t;
  lite         : txn_t;
  trk          : array [agent_t] of trk_t;
  chain        : array [0..2] of agent_t;
  chain_len    : 0..3;
  presence     : array [ace_t] of boolean;
  owner_unique : boolean;
  poison       : boolean;
  mem          : age_t;
  mem_wr       : array [agent_t] of mem_wr_t;
  mem_rd       : array [agent_t] of boolean;
  drain        : array [agent_t] of mem_wr_t;
  faulted      : boolean;

-- Age one copy
function older(a : age_t) : age_t;
begin
  if a = 2 then return 2; else return a + 1; endif;
end;

function mem_update(t : txn_t) : boolean;
begin
  return t = WRITE_BACK | t = WRITE_CLEAN | t = EVICT;
end;

-- Age every other copy on a store
procedure store_event();
begin
  mem := older(mem);
  for p : ace_t do
    if master[p].cache != CI then master[p].age := older(master[p].age); endif;
    if master[p].aw & master[p].pending != EVICT then
      master[p].wb_age := older(master[p].wb_age);
    endif;
    if cr[p].valid & cr[p].data_transfer then cr[p].age := older(cr[p].age); endif;
  endfor;
  for a : agent_t do
    if mem_wr[a].valid then mem_wr[a].age := older(mem_wr[a].age); endif;
    if drain[a].valid then drain[a].age := older(drain[a].age); endif;
    if trk[a].phase != P_IDLE then
      if trk[a].phase != P_CHAIN & !mem_update(trk[a].txn) then
        if trk[a].have then trk[a].data_age := older(trk[a].data_age); endif;
      endif;
      if trk[a].txn = WRITE_BACK | trk[a].txn = WRITE_CLEAN then
        trk[a].wb_age := older(trk[a].wb_age);
      endif;
      if trk[a].txn = READ_ONCE & trk[a].phase != P_CHAIN then
        trk[a].stores_since := older(trk[a].stores_since);
      endif;
    endif;
  endfor;
end;

-- Keep the chain
function is_head(a : agent_t) : boolean;
begin
  return chain_len > 0 & chain[0] = a;
end;

procedure chain_remove(a : agent_t);
var j : 0..3;
begin
  j := 0;
  while j < chain_len & chain[j] != a do j := j + 1; endwhile;
  assert j < chain_len "chain_remove of a tracker not in the chain";
  while j + 1 < chain_len do
    chain[j] := chain[j + 1];
    j := j + 1;
  endwhile;
  chain_len := chain_len - 1;
  undefine chain[chain_len];
end;

procedure chain_append(a : agent_t);
begin
  assert chain_len < 3 "chain overflow";
  chain[chain_len] := a;
  chain_len := chain_len + 1;
end;

-- Classify transactions
function is_cmo(t : txn_t) : boolean;
begin
  return t = CLEAN_SHARED | t = CLEAN_INVALID | t = MAKE_INVALID;
end;

-- Cache maintenance from the ACE-Lite master releases at B as well, since its
-- answer needs no acknowledge
function line_holding(t : txn_t) : boolean;
begin
  return t = READ_SHARED | t = READ_CLEAN | t = READ_UNIQUE
       | t = CLEAN_UNIQUE | t = MAKE_UNIQUE | is_cmo(t);
end;

function is_read(t : txn_t) : boolean;
begin
  return t = READ_SHARED | t = READ_CLEAN | t = READ_UNIQUE | t = READ_ONCE;
end;

function snoop_of(t : txn_t) : snp_t;
begin
  switch t
    case READ_SHARED       : return SNP_READ_SHARED;
    case READ_CLEAN        : return SNP_READ_CLEAN;
    case READ_UNIQUE       : return SNP_READ_UNIQUE;
    case CLEAN_UNIQUE      : return SNP_CLEAN_INVALID;
    case MAKE_UNIQUE       : return SNP_MAKE_INVALID;
    case READ_ONCE         : return SNP_READ_ONCE;
    case WRITE_UNIQUE      : return SNP_CLEAN_INVALID;
    case WRITE_LINE_UNIQUE : return SNP_MAKE_INVALID;
    case CLEAN_SHARED      : return SNP_CLEAN_SHARED;
    case CLEAN_INVALID     : return SNP_CLEAN_INVALID;
    case MAKE_INVALID      : return SNP_MAKE_INVALID;
  else
    error "no snoop for this type";
  endswitch;
end;

function invalidating(s : snp_t) : boolean;
begin
  return s = SNP_READ_UNIQUE | s = SNP_CLEAN_INVALID | s = SNP_MAKE_INVALID;
end;

procedure trk_clear(a : agent_t);
begin
  undefine trk[a];
  trk[a].phase := P_IDLE;
end;

procedure trk_alloc(a : agent_t; t : txn_t);
begin
  trk_clear(a);
  trk[a].phase := P_CHAIN;
  trk[a].txn := t;
  trk[a].released := false;
  trk[a].acked := false;
  chain_append(a);
end;

-- Apply the quarantine mask
procedure filter_mask();
begin
  for p : ace_t do
    if master[p].dead & presence[p] then
      if owner_unique then poison := true; endif;
      presence[p] := false;
    endif;
  endfor;
  if !presence[0] & !presence[1] then owner_unique := false; endif;
end;

procedure mem_write(a : agent_t; age : age_t; partial : boolean);
begin
  assert !mem_wr[a].valid "second memory write from one tracker";
  mem_wr[a].valid := true;
  mem_wr[a].age := age;
  mem_wr[a].partial := partial;
end;

procedure mem_read(a : agent_t);
begin
  mem_rd[a] := true;
  trk[a].phase := P_READ;
end;

-- Release and retire a tracker
procedure try_release(a : agent_t);
var t  : txn_t;
    ok : boolean;
begin
  t := trk[a].txn;
  if !trk[a].released & trk[a].phase = P_ACK then
    if line_holding(t) then
      ok := trk[a].acked & (!FIX_RELEASE_ON_B | !mem_wr[a].valid);
    elsif t = READ_ONCE then
      ok := !mem_wr[a].valid;
    else
      ok := true;
    endif;
    if ok then
      trk[a].released := true;
      chain_remove(a);
    endif;
  endif;
  -- Hand a write still in flight to the memory port
  if trk[a].released & trk[a].acked & !mem_rd[a] then
    if !mem_wr[a].valid then
      trk_clear(a);
    elsif !drain[a].valid then
      drain[a] := mem_wr[a];
      undefine mem_wr[a];
      mem_wr[a].valid := false;
      trk_clear(a);
    endif;
  endif;
end;

-- Continue after snoops
procedure proceed(a : agent_t);
var t : txn_t;
begin
  t := trk[a].txn;
  switch t
    case READ_SHARED, READ_CLEAN:
      if trk[a].err then
        trk[a].phase := P_RESP;
      else
        if (trk[a].pass_dirty | trk[a].unique_kept) & trk[a].have then
          mem_write(a, trk[a].data_age, false);
        endif;
        if trk[a].have then trk[a].phase := P_RESP; else mem_read(a); endif;
      endif;
    case READ_UNIQUE:
      if trk[a].err | trk[a].have then trk[a].phase := P_RESP; else mem_read(a); endif;
    case READ_ONCE:
      if trk[a].err then
        trk[a].phase := P_RESP;
      else
        if trk[a].pass_dirty & trk[a].have then mem_write(a, trk[a].data_age, false); endif;
        if trk[a].have then trk[a].phase := P_RESP; else mem_read(a); endif;
      endif;
    case CLEAN_UNIQUE:
      if trk[a].pass_dirty & trk[a].have then mem_write(a, trk[a].data_age, false); endif;
      trk[a].phase := P_RESP;
    case MAKE_UNIQUE, MAKE_INVALID:
      trk[a].phase := P_RESP;
    case CLEAN_SHARED, CLEAN_INVALID:
      if !trk[a].err & trk[a].pass_dirty & trk[a].have then
        mem_write(a, trk[a].data_age, false);
      endif;
      trk[a].phase := P_RESP;
    case WRITE_UNIQUE:
      store_event();
      mem_write(a, 0, !(trk[a].pass_dirty & trk[a].have));
      trk[a].phase := P_WRITE;
    case WRITE_LINE_UNIQUE:
      store_event();
      mem_write(a, 0, false);
      trk[a].phase := P_WRITE;
  else
    error "proceed on a memory-update type";
  endswitch;
end;

-- Start the bypassing write
procedure start_bypass(p : ace_t);
begin
  trk[p].bypass := true;
  chain_remove(p);
  if trk[p].txn = EVICT then
    error "Evict cannot be write-pending";
  endif;
  mem_write(p, trk[p].wb_age, false);
  trk[p].phase := P_WRITE;
end;

procedure after_snoop(a : agent_t);
var p : ace_t;
begin
  if trk[a].waiting then
    p := trk[a].wait_port;
    trk[a].phase := P_WB_WAIT;
    if trk[p].phase = P_CHAIN & (trk[p].txn = WRITE_BACK | trk[p].txn = WRITE_CLEAN) then
      start_bypass(p);
    endif;
  else
    proceed(a);
  endif;
end;

-- Keep the writer after a WriteClean
function writer_kept(a : agent_t) : boolean;
begin
  return trk[a].wb_clean & !invalidating(snoop_of(trk[a].txn));
end;

-- Check a snoop answer choice
function choice_ok(state : cache_t; s : snp_t; keep : boolean; data : boolean; pass : boolean) : boolean;
var dirty : boolean;
begin
  dirty := state = SD | state = UD;
  if state = CI then return !keep & !data & !pass; endif;
  if invalidating(s) then
    if keep | pass then return false; endif;
    if s = SNP_MAKE_INVALID | (s = SNP_CLEAN_INVALID & !dirty) then return !data; endif;
    if dirty then return data; endif;
    return true;
  endif;
  if s = SNP_READ_ONCE then
    return keep & (dirty | !pass) & (!dirty | data);
  endif;
  if s = SNP_CLEAN_SHARED then
    return pass = dirty & (!dirty | data);
  endif;
  return (!dirty | data) & (dirty | !pass) & (keep | !dirty | pass);
end;

function can_issue(p : ace_t) : boolean;
begin
  return !master[p].dead & master[p].pending = NONE & trk[p].phase = P_IDLE;
end;

startstate
begin
  for p : ace_t do
    master[p].cache := CI;
    undefine master[p].age;
    master[p].pending := NONE;
    master[p].aw := false;
    master[p].ack_due := false;
    master[p].reissue := false;
    master[p].dead := false;
    undefine master[p].wb_age;
    undefine ac[p];
    ac[p].valid := false;
    undefine cr[p];
    cr[p].valid := false;
    presence[p] := false;
  endfor;
  lite := NONE;
  for a : agent_t do
    trk_clear(a);
    undefine mem_wr[a];
    mem_wr[a].valid := false;
    undefine drain[a];
    drain[a].valid := false;
    mem_rd[a] := false;
  endfor;
  undefine chain;
  chain_len := 0;
  owner_unique := false;
  poison := false;
  mem := 0;
  faulted := false;
end;

-- Issue ACE master requests

ruleset p : ace_t do

  rule "ace issue ReadShared"
    can_issue(p) & !master[p].reissue & master[p].cache = CI
  ==>
  begin
    master[p].pending := READ_SHARED;
    trk_alloc(p, READ_SHARED);
  end;

  rule "ace issue ReadClean"
    can_issue(p) & !master[p].reissue & master[p].cache = CI
  ==>
  begin
    master[p].pending := READ_CLEAN;
    trk_alloc(p, READ_CLEAN);
  end;

  rule "ace issue ReadUnique"
    can_issue(p) & master[p].cache = CI
  ==>
  begin
    master[p].pending := READ_UNIQUE;
    master[p].reissue := false;
    trk_alloc(p, READ_UNIQUE);
  end;

  rule "ace issue CleanUnique"
    can_issue(p) & (master[p].cache = SC | master[p].cache = SD)
  ==>
  begin
    master[p].pending := CLEAN_UNIQUE;
    trk_alloc(p, CLEAN_UNIQUE);
  end;

  rule "ace issue MakeUnique"
    can_issue(p) & !master[p].reissue
    & (master[p].cache = CI | master[p].cache = SC)
  ==>
  begin
    master[p].pending := MAKE_UNIQUE;
    trk_alloc(p, MAKE_UNIQUE);
  end;

  -- Cache maintenance leaves the requester's own line state as it is
  rule "ace issue CleanShared"
    can_issue(p) & !master[p].reissue
    & (master[p].cache = CI | master[p].cache = SC | master[p].cache = UC)
  ==>
  begin
    master[p].pending := CLEAN_SHARED;
    trk_alloc(p, CLEAN_SHARED);
  end;

  rule "ace issue CleanInvalid"
    can_issue(p) & !master[p].reissue & master[p].cache = CI
  ==>
  begin
    master[p].pending := CLEAN_INVALID;
    trk_alloc(p, CLEAN_INVALID);
  end;

  rule "ace issue MakeInvalid"
    can_issue(p) & !master[p].reissue & master[p].cache = CI
  ==>
  begin
    master[p].pending := MAKE_INVALID;
    trk_alloc(p, MAKE_INVALID);
  end;

  rule "ace issue WriteBack"
    can_issue(p) & (master[p].cache = SD | master[p].cache = UD)
  ==>
  begin
    master[p].pending := WRITE_BACK;
    master[p].aw := true;
    master[p].wb_age := master[p].age;
    master[p].cache := CI;
    undefine master[p].age;
  end;

  rule "ace issue WriteClean"
    can_issue(p) & (master[p].cache = SD | master[p].cache = UD)
  ==>
  begin
    master[p].pending := WRITE_CLEAN;
    master[p].aw := true;
    master[p].wb_age := master[p].age;
    if master[p].cache = SD then master[p].cache := SC; else master[p].cache := UC; endif;
  end;

  rule "ace issue Evict"
    can_issue(p) & (master[p].cache = SC | master[p].cache = UC)
  ==>
  begin
    master[p].pending := EVICT;
    master[p].aw := true;
    master[p].cache := CI;
    undefine master[p].age;
  end;

  -- Store to a unique line
  rule "ace store"
    !master[p].dead & (master[p].cache = UC | master[p].cache = UD)
    & (master[p].pending = NONE | (master[p].ack_due & is_read(master[p].pending)))
  ==>
  begin
    store_event();
    master[p].cache := UD;
    master[p].age := 0;
  end;

  rule "ace send RACK or WACK"
    !master[p].dead & master[p].ack_due
  ==>
  begin
    assert trk[p].phase = P_ACK "RACK or WACK without a waiting tracker";
    master[p].ack_due := false;
    master[p].pending := NONE;
    trk[p].acked := true;
    try_release(p);
  end;

  -- Allocate a memory-update write
  rule "poc allocate write"
    master[p].aw
  ==>
  begin
    master[p].aw := false;
    trk_alloc(p, master[p].pending);
    trk[p].bypass := false;
    if master[p].pending != EVICT then trk[p].wb_age := master[p].wb_age; endif;
    undefine master[p].wb_age;
    -- Bypass when the write-pending CR came first
    if chain_len > 0 & master[p].pending != EVICT then
      if trk[chain[0]].phase = P_WB_WAIT & trk[chain[0]].wait_port = p & !trk[chain[0]].wb_done then
        start_bypass(p);
      endif;
    endif;
  end;

  -- Answer a snoop with a write pending
  rule "ace answer snoop, write pending"
    !master[p].dead & ac[p].valid & !master[p].ack_due
    & (master[p].pending = WRITE_BACK | master[p].pending = WRITE_CLEAN)
  ==>
  begin
    cr[p].valid := true;
    cr[p].data_transfer := false;
    cr[p].pass_dirty := false;
    cr[p].is_shared := true;
    cr[p].was_unique := false;
    cr[p].write_pending := true;
    undefine cr[p].age;
    if invalidating(ac[p].snp) then
      master[p].cache := CI;
      undefine master[p].age;
    elsif ac[p].snp != SNP_READ_ONCE & master[p].cache != CI then
      master[p].cache := SC;
    endif;
    undefine ac[p];
    ac[p].valid := false;
  end;

  -- Answer a snoop from the line state
  ruleset keep : boolean; data : boolean; pass : boolean do
    rule "ace answer snoop"
      !master[p].dead & ac[p].valid
      & !((master[p].pending = WRITE_BACK | master[p].pending = WRITE_CLEAN) & !master[p].ack_due)
      & choice_ok(master[p].cache, ac[p].snp, keep, data, pass)
    ==>
    var s      : snp_t;
        before : cache_t;
        dirty  : boolean;
    begin
      assert !master[p].ack_due | !line_holding(master[p].pending)
        "snoop reached a master before its RACK";
      s := ac[p].snp;
      before := master[p].cache;
      dirty := before = SD | before = UD;
      cr[p].valid := true;
      cr[p].write_pending := false;
      cr[p].data_transfer := data;
      cr[p].was_unique := before = UC | before = UD;
      if before = CI then
        cr[p].pass_dirty := false;
        cr[p].is_shared := false;
      elsif invalidating(s) then
        cr[p].pass_dirty := dirty & s != SNP_MAKE_INVALID;
        cr[p].is_shared := false;
        master[p].cache := CI;
      elsif s = SNP_CLEAN_SHARED then
        -- Keep a unique copy unique, as the protocol allows
        cr[p].pass_dirty := pass;
        cr[p].is_shared := keep;
        if !keep then
          master[p].cache := CI;
        elsif before = UC | before = UD then
          master[p].cache := UC;
        else
          master[p].cache := SC;
        endif;
      elsif s = SNP_READ_ONCE then
        cr[p].pass_dirty := pass;
        cr[p].is_shared := true;
        if pass then
          if before = UD then master[p].cache := UC; else master[p].cache := SC; endif;
        endif;
      else
        cr[p].pass_dirty := pass;
        cr[p].is_shared := keep;
        if !keep then
          master[p].cache := CI;
        elsif dirty & !pass then
          master[p].cache := SD;
        else
          master[p].cache := SC;
        endif;
      endif;
      if data then cr[p].age := master[p].age; else undefine cr[p].age; endif;
      if master[p].cache = CI then undefine master[p].age; endif;
      undefine ac[p];
      ac[p].valid := false;
    end;
  endruleset;

  -- Stop answering snoops
  rule "ace stops answering"
    ALLOW_FAULT & !faulted & !master[p].dead & ac[p].valid
  ==>
  begin
    faulted := true;
    master[p].dead := true;
    master[p].ack_due := false;
    master[p].cache := CI;
    undefine master[p].age;
    master[p].reissue := false;
  end;

  -- Time out the snoop
  rule "poc snoop timeout"
    master[p].dead & ac[p].valid
  ==>
  var a : agent_t;
  begin
    assert chain_len > 0 "snoop without a tracker";
    a := chain[0];
    undefine ac[p];
    ac[p].valid := false;
    trk[a].targets[p] := false;
    trk[a].kept[p] := false;
    if presence[p] & owner_unique then poison := true; endif;
    filter_mask();
    if poison & is_read(trk[a].txn) then trk[a].err := true; endif;
    if !trk[a].targets[0] & !trk[a].targets[1] then after_snoop(a); endif;
  end;

  -- Collect a snoop response
  rule "poc take CR"
    cr[p].valid
  ==>
  var a : agent_t;
  begin
    assert chain_len > 0 "CR without a tracker";
    a := chain[0];
    assert trk[a].phase = P_SNOOP & trk[a].targets[p] "CR the tracker did not expect";
    trk[a].targets[p] := false;
    if cr[p].write_pending then
      assert !trk[a].waiting "two write-pending answers";
      trk[a].waiting := true;
      trk[a].wait_port := p;
      trk[a].wb_done := false;
      trk[a].wb_clean := master[p].pending = WRITE_CLEAN;
      trk[a].kept[p] := false;
    else
      trk[a].kept[p] := cr[p].is_shared;
      if cr[p].pass_dirty then trk[a].pass_dirty := true; endif;
      if cr[p].was_unique & cr[p].is_shared & cr[p].data_transfer then trk[a].unique_kept := true; endif;
      if cr[p].data_transfer & !trk[a].have then
        trk[a].have := true;
        trk[a].data_age := cr[p].age;
      endif;
    endif;
    undefine cr[p];
    cr[p].valid := false;
    if !trk[a].targets[0] & !trk[a].targets[1] then after_snoop(a); endif;
  end;

  -- Time out RACK or WACK
  rule "poc ack timeout"
    master[p].dead & trk[p].phase = P_ACK & !trk[p].acked
  ==>
  begin
    trk[p].acked := true;
    try_release(p);
  end;

endruleset;

-- Issue ACE-Lite requests

rule "lite issue ReadOnce"
  lite = NONE & trk[2].phase = P_IDLE
==>
begin
  lite := READ_ONCE;
  trk_alloc(2, READ_ONCE);
end;

rule "lite issue WriteUnique"
  lite = NONE & trk[2].phase = P_IDLE
==>
begin
  lite := WRITE_UNIQUE;
  trk_alloc(2, WRITE_UNIQUE);
end;

rule "lite issue WriteLineUnique"
  lite = NONE & trk[2].phase = P_IDLE
==>
begin
  lite := WRITE_LINE_UNIQUE;
  trk_alloc(2, WRITE_LINE_UNIQUE);
end;

rule "lite issue CleanShared"
  lite = NONE & trk[2].phase = P_IDLE
==>
begin
  lite := CLEAN_SHARED;
  trk_alloc(2, CLEAN_SHARED);
end;

rule "lite issue CleanInvalid"
  lite = NONE & trk[2].phase = P_IDLE
==>
begin
  lite := CLEAN_INVALID;
  trk_alloc(2, CLEAN_INVALID);
end;

rule "lite issue MakeInvalid"
  lite = NONE & trk[2].phase = P_IDLE
==>
begin
  lite := MAKE_INVALID;
  trk_alloc(2, MAKE_INVALID);
end;

-- Start at the chain head

ruleset a : agent_t do

  rule "poc start"
    trk[a].phase = P_CHAIN & is_head(a)
  ==>
  var t   : txn_t;
      any : boolean;
  begin
    t := trk[a].txn;
    if (t = WRITE_BACK | t = WRITE_CLEAN) & FIX_DROP_QUARANTINED_WB & !presence[a] then
      -- Drop the data. The snoop timeout already took the line from this port,
      -- and a full-line write since then may have cleared the poison.
      assert master[a].dead "write-back from a port the filter does not list";
      chain_remove(a);
      trk[a].released := true;
      trk[a].phase := P_ACK;
    elsif t = WRITE_BACK | t = WRITE_CLEAN then
      mem_write(a, trk[a].wb_age, false);
      trk[a].phase := P_WRITE;
    elsif t = EVICT then
      trk[a].phase := P_RESP;
    else
      trk[a].pass_dirty := false;
      trk[a].unique_kept := false;
      trk[a].have := false;
      trk[a].waiting := false;
      trk[a].err := poison & (is_read(t) | t = CLEAN_UNIQUE | is_cmo(t));
      if t = READ_ONCE then trk[a].stores_since := 0; endif;
      any := false;
      for p : ace_t do
        trk[a].kept[p] := false;
        trk[a].targets[p] := presence[p] & p != a & !master[p].dead & !trk[a].err;
        if trk[a].targets[p] then
          assert !ac[p].valid & !cr[p].valid "second snoop outstanding at a port";
          ac[p].valid := true;
          ac[p].snp := snoop_of(t);
          any := true;
        endif;
      endfor;
      trk[a].phase := P_SNOOP;
      if !any then after_snoop(a); endif;
    endif;
  end;

  -- Land a memory write. Writes land in any order and reads do not wait for
  -- them, as on AXI with one ID per tracker.
  rule "mem write lands"
    mem_wr[a].valid
  ==>
  var w : trk_t;
  begin
    if !mem_wr[a].partial then
      mem := mem_wr[a].age;
    elsif mem_wr[a].age = 0 & mem = 1 then
      mem := 0;
    else
      mem := 2;
    endif;
    undefine mem_wr[a];
    mem_wr[a].valid := false;

    if trk[a].phase = P_WRITE then
      if trk[a].txn = WRITE_BACK | trk[a].txn = WRITE_CLEAN then
        if trk[a].bypass then
          for q : agent_t do
            if trk[q].phase = P_WB_WAIT & trk[q].wait_port = a then
              trk[q].wb_done := true;
            endif;
          endfor;
        else
          if trk[a].txn = WRITE_BACK then presence[a] := false; endif;
          if !presence[0] & !presence[1] then owner_unique := false; endif;
          filter_mask();
          chain_remove(a);
        endif;
        trk[a].released := true;
        trk[a].phase := P_ACK;
        if !master[a].dead then
          master[a].ack_due := true;
        endif;
      else
        -- Finish a unique write
        for p : ace_t do
          if trk[a].kept[p] then error "holder kept a copy across a unique write"; endif;
          presence[p] := false;
        endfor;
        owner_unique := false;
        if trk[a].txn = WRITE_LINE_UNIQUE then poison := false; endif;
        chain_remove(a);
        lite := NONE;
        trk_clear(a);
      endif;
    else
      try_release(a);
    endif;
  end;

  rule "mem drained write lands"
    drain[a].valid
  ==>
  begin
    assert !drain[a].partial "partial write left behind a released tracker";
    mem := drain[a].age;
    undefine drain[a];
    drain[a].valid := false;
  end;

  rule "mem read returns"
    mem_rd[a]
  ==>
  begin
    mem_rd[a] := false;
    trk[a].have := true;
    trk[a].data_age := mem;
    trk[a].phase := P_RESP;
  end;

  rule "poc write-pending wait done"
    trk[a].phase = P_WB_WAIT & trk[a].wb_done
  ==>
  begin
    proceed(a);
  end;

  -- Update the filter and respond
  rule "poc respond"
    trk[a].phase = P_RESP
  ==>
  var t           : txn_t;
      other       : boolean;
      kept_any    : boolean;
      writer_copy : boolean;
  begin
    t := trk[a].txn;

    -- Apply the pending writer's end state
    if t != EVICT & trk[a].waiting then
      writer_copy := writer_kept(a);
      trk[a].kept[trk[a].wait_port] := writer_copy;
      if !writer_copy then presence[trk[a].wait_port] := false; endif;
    endif;

    if t = READ_SHARED | t = READ_CLEAN then
      if !trk[a].err then
        other := false;
        for p : ace_t do
          if p != a then
            if trk[a].targets[p] then error "CR missing at response"; endif;
            presence[p] := presence[p] & (trk[a].kept[p] | master[p].dead);
            other := other | presence[p];
          endif;
        endfor;
        presence[a] := true;
        owner_unique := !other;
        if !master[a].dead then
          assert trk[a].data_age = 0 "read returned data that is not the latest store";
          if other then master[a].cache := SC; else master[a].cache := UC; endif;
          master[a].age := trk[a].data_age;
        endif;
        filter_mask();
      endif;
    elsif t = READ_UNIQUE then
      if !trk[a].err then
        for p : ace_t do
          if p != a then presence[p] := false; endif;
        endfor;
        presence[a] := true;
        owner_unique := true;
        if !master[a].dead then
          assert trk[a].data_age = 0 "ReadUnique returned data that is not the latest store";
          if trk[a].pass_dirty then master[a].cache := UD; else master[a].cache := UC; endif;
          master[a].age := trk[a].data_age;
        endif;
        filter_mask();
      endif;
    elsif t = CLEAN_UNIQUE | t = MAKE_UNIQUE then
      for p : ace_t do
        if p != a then presence[p] := false; endif;
      endfor;
      presence[a] := true;
      owner_unique := true;
      if t = MAKE_UNIQUE then poison := false; endif;
      if !master[a].dead then
        if t = MAKE_UNIQUE | master[a].cache != CI then
          -- Store before RACK, which keeps the store atomic
          store_event();
          master[a].cache := UD;
          master[a].age := 0;
        else
          -- Lost the CleanUnique race, so reissue ReadUnique
          master[a].reissue := true;
        endif;
      endif;
      filter_mask();
    elsif t = READ_ONCE then
      if !trk[a].err then
        assert trk[a].data_age <= trk[a].stores_since | trk[a].stores_since = 2
          "ReadOnce returned data older than its window";
      endif;
      lite := NONE;
    elsif t = CLEAN_SHARED then
      if !trk[a].err then
        kept_any := false;
        for p : ace_t do
          if p != a then
            if trk[a].targets[p] then error "CR missing at response"; endif;
            presence[p] := presence[p] & (trk[a].kept[p] | master[p].dead);
            kept_any := kept_any | trk[a].kept[p];
          endif;
        endfor;
        if FIX_CLEAN_SHARED_OWNER then
          owner_unique := owner_unique & (kept_any | (a != 2 & presence[a]));
        else
          owner_unique := owner_unique & kept_any;
        endif;
        filter_mask();
      endif;
      if a = 2 then lite := NONE; endif;
    elsif t = CLEAN_INVALID | t = MAKE_INVALID then
      if !trk[a].err then
        for p : ace_t do
          if p != a then
            if trk[a].targets[p] then error "CR missing at response"; endif;
            presence[p] := false;
          endif;
        endfor;
        owner_unique := false;
        -- Dropped dirty data leaves memory as the line's value
        if t = MAKE_INVALID then mem := 0; endif;
      endif;
      if a = 2 then lite := NONE; endif;
    elsif t = EVICT then
      presence[a] := false;
      if !presence[0] & !presence[1] then owner_unique := false; endif;
      chain_remove(a);
      trk[a].released := true;
    else
      error "respond on an unexpected type";
    endif;

    trk[a].phase := P_ACK;
    if a = 2 then
      trk[a].acked := true;
    elsif !master[a].dead then
      master[a].ack_due := true;
    endif;
    try_release(a);
  end;

endruleset;

-- Checks

invariant "single writer"
  forall p : ace_t do
    (!master[p].dead & (master[p].cache = UC | master[p].cache = UD))
    -> forall q : ace_t do q = p | master[q].dead | master[q].cache = CI endforall
  endforall;

invariant "valid copy holds the latest data"
  forall p : ace_t do
    (!master[p].dead & master[p].cache != CI) -> master[p].age = 0
  endforall;

invariant "filter covers every valid copy"
  forall p : ace_t do
    (!master[p].dead & master[p].cache != CI) -> presence[p]
  endforall;

invariant "owner-unique names the only holder"
  owner_unique -> !(presence[0] & presence[1]);

invariant "memory is current when nobody holds dirty data"
  (chain_len = 0 & !poison
   & forall p : ace_t do master[p].dead | (master[p].cache != SD & master[p].cache != UD & master[p].pending = NONE) endforall
   & forall a : agent_t do !mem_wr[a].valid & !drain[a].valid endforall)
  -> mem = 0;

cover "CleanUnique loser reissues ReadUnique"
  exists p : ace_t do master[p].reissue & master[p].pending = NONE endexists;

cover "write-pending answer before the WriteBack is allocated"
  exists a : agent_t do
    trk[a].phase = P_WB_WAIT & master[trk[a].wait_port].aw
  endexists;

cover "write-pending answer after the WriteBack is allocated"
  exists a : agent_t do
    trk[a].phase = P_WB_WAIT & !master[trk[a].wait_port].aw & !trk[a].wb_done
  endexists;

cover "MakeInvalid snoop reaches a dirty copy"
  exists p : ace_t do
    ac[p].valid & ac[p].snp = SNP_MAKE_INVALID & (master[p].cache = SD | master[p].cache = UD)
  endexists;

cover "partial WriteUnique merged over dirty data"
  trk[2].phase = P_WRITE & trk[2].txn = WRITE_UNIQUE & mem_wr[2].valid & !mem_wr[2].partial;

cover "snoop timeout poisons the line"
  poison;

cover "CleanShared snoop leaves a unique copy"
  exists p : ace_t do
    trk[2].phase = P_RESP & trk[2].txn = CLEAN_SHARED & trk[2].kept[p]
    & master[p].cache = UC & owner_unique
  endexists;

cover "CleanInvalid takes dirty data to memory"
  exists a : agent_t do
    mem_wr[a].valid & trk[a].phase != P_IDLE & trk[a].txn = CLEAN_INVALID
  endexists;

liveness "every tracker retires"
  forall a : agent_t do trk[a].phase = P_IDLE endforall;
