-- One data TCM bank word or one program TCM word with every requester of its
-- arbiter, one clock per "cycle" rule. A word holds two halves (a partial
-- write replaces one) with an abstract code state. The data bank decides each
-- grant a cycle ahead from the requests held at the start of the cycle, and
-- the core has one access in R and one in E1 against a store buffer of one
-- entry. To finish in five minutes it leaves out the data TCM scrubber,
-- squashes other than those of a failed core read, more than one store-buffer
-- entry, more than two upsets per run and the banks kept for a replayed access. It promotes a drain and makes a program TCM beat overdue after 2
-- cycles against 8 in the design, so its wait bounds hold for those sizes only.

const
  MAX_UPSETS : 2;
  PROMOTE_AGE : 2;
  DMA_WAIT_MAX : 4;        -- data TCM beat, decisions lost
  PDMA_WAIT_MAX : 4;       -- program TCM beat, outside a replay
  PDMA_AGE : 2;            -- program TCM beat overdue after this wait
  PDMA_SPAN_MAX : 5;       -- program TCM beat, replays included
  REPAIR_WAIT_MAX : 2;
  CORE_WAIT_MAX : 9;
  DRAIN_WAIT_MAX : 9;
  REWRITE_WAIT_MAX : 4;    -- program TCM repair asked for by a DMA read
  REPLAY_FETCH_WAIT_MAX : 1;

  -- Earlier rules, kept so that the checks can be shown to catch them.
  OLD_SCRUB_NO_HOLD : false;
  OLD_REPAIR_KEPT_DATA : false;
  OLD_RMW_NO_POISON : false;
  OLD_REPAIR_BEFORE_REPLAY : false;
  OLD_PDMA_NO_AGE : false;
  OLD_OVERLAP_BUFFER_ONLY : false;

  INITIAL_VALUE : 0;
  STORE_VALUE : 1;
  DMA_VALUE : 2;
  GARBAGE : 3;

type
  half_t : 0..3;
  ecc_t : enum { CLEAN, CE, UE, POISON };
  kind_t : enum { DATA_WORD, PROGRAM_WORD };
  who_t : enum { NOBODY, CORE, DRAIN, DMA, SCRUB, REPAIR, FETCH };
  side_t : 0..1;           -- which half a partial write replaces
  op_t : enum { A_NONE, A_LOAD, A_CHECK, A_FULL };

  word_t : record
    lo : half_t;
    hi : half_t;
    ecc : ecc_t;
  end;

  -- read data returned one cycle after a grant
  response_t : record
    valid : boolean;
    data : word_t;
    expect_lo : half_t;    -- last written value when the bank was read
    expect_hi : half_t;
  end;

  -- one core access: a load, the check read of a sub-word store, or a
  -- full-word store, which reads nothing
  access_t : record
    op : op_t;
    overlap : boolean;     -- E1 only, registered in R
    wait : 0..CORE_WAIT_MAX;
  end;

  store_t : record
    st : enum { SB_EMPTY, SB_PEND, SB_COMMITTED, SB_HELD };
    full : boolean;
    side : side_t;
    checked : boolean;     -- the check read came back clean
    urgent : boolean;      -- buffer full
    age : 0..PROMOTE_AGE;
    wait : 0..DRAIN_WAIT_MAX;
  end;

  dma_t : record
    st : enum { D_IDLE, D_REQ, D_WAIT, D_HELD };
    op : enum { D_READ, D_FULL, D_PART };
    side : side_t;
    lost : 0..2;
    wait : 0..DMA_WAIT_MAX + PDMA_WAIT_MAX;
    age : 0..PDMA_AGE;
    span : 0..PDMA_SPAN_MAX;
  end;

  scrub_t : enum { S_IDLE, S_REQ, S_HELD, S_WRITE_REQ };

  repair_t : record
    st : enum { R_IDLE, R_PENDING, R_AFTER_FETCH, R_REQ, R_HELD };
    for_fetch : boolean;   -- starts after the replay fetch is granted
    kept : word_t;         -- corrected data from the detecting read
    wait : 0..REWRITE_WAIT_MAX;
  end;

  fetch_t : record
    st : enum { F_IDLE, F_REQ, F_WAIT, F_TO_COMMIT };
    redirect : boolean;
    replay : boolean;
    kept : word_t;         -- corrected word kept from D for substitution
    wait : 0..REPLAY_FETCH_WAIT_MAX;
  end;

var
  kind : kind_t;
  mem : word_t;
  ghost : word_t;          -- last written value, ecc field unused
  upsets : 0..MAX_UPSETS;
  errirq : boolean;
  holder : who_t;          -- read-modify-write holding the bank
  held : word_t;           -- what the holder read
  grant : who_t;           -- data bank grant flop, decided last cycle
  acc_r : access_t;
  acc_e1 : access_t;
  acc_e2 : access_t;
  core_rsp : response_t;
  store : store_t;
  dma : dma_t;
  dma_rsp : response_t;
  scrub : scrub_t;
  scrub_kept : word_t;
  repair : repair_t;
  fetch : fetch_t;
  fetch_rsp : response_t;
  replay_active : boolean;

-- CODE HELPERS

function readable(w : word_t) : boolean;
begin
  return w.ecc = CLEAN | w.ecc = CE;
end;

procedure clear_response(var r : response_t);
begin
  r.valid := false;
  undefine r.data;
  undefine r.expect_lo;
  undefine r.expect_hi;
end;

procedure send(var r : response_t);
begin
  r.valid := true;
  r.data := mem;
  r.expect_lo := ghost.lo;
  r.expect_hi := ghost.hi;
end;

-- A read returns the last written value or an error that gets logged.
function read_ok(r : response_t) : boolean;
begin
  return !readable(r.data)
         | (r.data.lo = r.expect_lo & r.data.hi = r.expect_hi);
end;

-- Merge new halves into what the holder read and write the word back. An
-- uncorrectable read gives poison, which is signalled on the error interrupt.
procedure merge_write(full : boolean; side : side_t; value : half_t);
var w : word_t;
begin
  w := held;
  if full | side = 0 then w.lo := value; end;
  if full | side = 1 then w.hi := value; end;
  if full then
    w.ecc := CLEAN;
  elsif readable(held) then
    w.ecc := CLEAN;
  elsif OLD_RMW_NO_POISON then
    w.ecc := CLEAN;
  else
    w.ecc := POISON;
    errirq := true;
  end;
  mem := w;
  if full | side = 0 then ghost.lo := value; end;
  if full | side = 1 then ghost.hi := value; end;
end;

-- The repair is requested once the failing bundle or DMA response reaches
-- the point where the error is acted on, some cycles after the read.
procedure start_repair(kept : word_t; for_fetch : boolean);
begin
  if repair.st = R_IDLE then
    repair.st := R_PENDING;
    repair.kept := kept;
    repair.for_fetch := for_fetch;
  end;
end;

procedure hold_bank(who : who_t);
begin
  holder := who;
  held := mem;
end;

procedure release_bank();
begin
  holder := NOBODY;
  undefine held;
end;

procedure clear_access(var a : access_t);
begin
  a.op := A_NONE;
  undefine a.overlap;
  undefine a.wait;
end;

procedure clear_store();
begin
  store.st := SB_EMPTY;
  undefine store.full;
  undefine store.side;
  undefine store.checked;
  undefine store.urgent;
  undefine store.age;
  undefine store.wait;
end;

-- Squash of the core accesses in flight and of an uncommitted store entry.
-- A grant already decided for the E1 access still reads the bank.
procedure squash_core();
begin
  clear_access(acc_r);
  clear_access(acc_e1);
  if store.st = SB_PEND then clear_store(); end;
end;

-- GRANTED ACCESSES

procedure grant_repair();
begin
  if OLD_REPAIR_KEPT_DATA then
    mem := repair.kept;
    mem.ecc := CLEAN;
    repair.st := R_IDLE;
    undefine repair.kept;
    undefine repair.for_fetch;
    undefine repair.wait;
  elsif mem.ecc = CE | kind = DATA_WORD then
    -- The data bank holds for the write slot whatever the read shows,
    -- because the next grant was decided before the read.
    hold_bank(REPAIR);
    repair.st := R_HELD;
    undefine repair.wait;
  else
    -- Clean now (rewritten since), or a second upset, which traps the bundle.
    repair.st := R_IDLE;
    undefine repair.kept;
    undefine repair.for_fetch;
    undefine repair.wait;
  end;
end;

procedure grant_scrub();
begin
  if scrub = S_WRITE_REQ then
    mem := scrub_kept;
    mem.ecc := CLEAN;
    scrub := S_IDLE;
    undefine scrub_kept;
  elsif mem.ecc = CE then
    if OLD_SCRUB_NO_HOLD then
      scrub_kept := mem;
      scrub := S_WRITE_REQ;
    else
      hold_bank(SCRUB);
      scrub := S_HELD;
    end;
  else
    scrub := S_IDLE;
  end;
end;

procedure grant_dma();
begin
  undefine dma.lost;
  undefine dma.wait;
  undefine dma.age;
  undefine dma.span;
  switch dma.op
  case D_READ:
    send(dma_rsp);
    dma.st := D_WAIT;
  case D_FULL:
    held := mem;
    merge_write(true, 0, DMA_VALUE);
    undefine held;
    dma.st := D_IDLE;
    undefine dma.op;
    undefine dma.side;
  case D_PART:
    hold_bank(DMA);
    dma.st := D_HELD;
  end;
end;

procedure grant_drain();
begin
  if store.full then
    held := mem;
    merge_write(true, 0, STORE_VALUE);
    undefine held;
    clear_store();
  else
    hold_bank(DRAIN);
    store.st := SB_HELD;
  end;
end;

procedure finish_hold();
begin
  switch holder
  case DRAIN:
    merge_write(false, store.side, STORE_VALUE);
    clear_store();
  case DMA:
    merge_write(false, dma.side, DMA_VALUE);
    dma.st := D_IDLE;
    undefine dma.op;
    undefine dma.side;
  case SCRUB:
    -- Write back only the value read while holding the bank.
    mem := held;
    mem.ecc := CLEAN;
    scrub := S_IDLE;
  case REPAIR:
    if held.ecc = CE then
      mem := held;
      mem.ecc := CLEAN;
    end;
    repair.st := R_IDLE;
    undefine repair.kept;
    undefine repair.for_fetch;
  else
    error "bank held by a requester that cannot hold it";
  end;
  release_bank();
end;

-- DATA BANK REQUESTS, FROM THE FLOPS AT THE START OF A CYCLE

-- Grants that read now and hold the bank for the next cycle
function starts_hold() : boolean;
begin
  switch grant
  case DMA: return dma.op = D_PART;
  case DRAIN: return !store.full;
  case REPAIR: return !OLD_REPAIR_KEPT_DATA;
  else return false;
  end;
end;

function reads_bank(a : access_t) : boolean;
begin
  return a.op = A_LOAD | a.op = A_CHECK;
end;

function is_store(a : access_t) : boolean;
begin
  return a.op = A_CHECK | a.op = A_FULL;
end;

-- E1 blocks on an overlapped entry that is still valid, and a store on a
-- buffer with no free entry.
function e1_blocked() : boolean;
begin
  if acc_e1.op = A_NONE then return false; end;
  if store.st = SB_EMPTY then return false; end;
  return acc_e1.overlap | is_store(acc_e1);
end;

-- E1 leaves this cycle: a read on its grant, a full-word store when it has
-- a free entry.
function e1_done() : boolean;
begin
  switch acc_e1.op
  case A_LOAD, A_CHECK: return grant = CORE & !e1_blocked();
  case A_FULL: return !e1_blocked();
  else return false;
  end;
end;

-- R's overlap and free-entry check: the buffer entry and the store in E1,
-- which takes the entry at the end of this cycle.
function r_overlap() : boolean;
begin
  if store.st != SB_EMPTY then return true; end;
  return !OLD_OVERLAP_BUFFER_ONLY & is_store(acc_e1);
end;

function r_enters() : boolean;
begin
  return acc_r.op != A_NONE & (acc_e1.op = A_NONE | e1_done());
end;

-- The core request for the next cycle: the access held in E1, or the one
-- entering E1 from R. A blocked access asks for nothing.
function core_request() : boolean;
begin
  if reads_bank(acc_e1) & !e1_done() then
    return !e1_blocked();
  end;
  return r_enters() & reads_bank(acc_r) & !r_overlap();
end;

-- BOOKKEEPING FOR REQUESTERS THAT LOST

procedure count_losers();
begin
  if dma.st = D_REQ then
    if dma.lost < 2 then dma.lost := dma.lost + 1; end;
    if kind = DATA_WORD then
      assert dma.wait < DMA_WAIT_MAX "data TCM DMA beat waited too long";
    elsif !replay_active then
      assert dma.wait < PDMA_WAIT_MAX "program TCM DMA beat waited too long";
    end;
    if kind = DATA_WORD | !replay_active then dma.wait := dma.wait + 1; end;
    if kind = PROGRAM_WORD then
      assert dma.span < PDMA_SPAN_MAX "program TCM DMA beat waited too long across a replay";
      dma.span := dma.span + 1;
      if dma.age < PDMA_AGE then dma.age := dma.age + 1; end;
    end;
  end;
  if repair.st = R_REQ then
    if kind = PROGRAM_WORD & !repair.for_fetch then
      assert repair.wait < REWRITE_WAIT_MAX "program TCM rewrite waited too long";
    else
      assert repair.wait < REPAIR_WAIT_MAX "repair waited too long";
    end;
    repair.wait := repair.wait + 1;
  end;
  if fetch.st = F_REQ & fetch.replay then
    assert fetch.wait < REPLAY_FETCH_WAIT_MAX "replay fetch waited too long";
    fetch.wait := fetch.wait + 1;
  end;
end;

function responses_pending() : boolean;
begin
  return core_rsp.valid | dma_rsp.valid | fetch_rsp.valid;
end;

-- CLOCK

rule "data bank cycle"
  kind = DATA_WORD & !responses_pending()
==>
var next : who_t;
var core_req : boolean;
var enters : boolean;
var leaves : boolean;
var overlap : boolean;
var promoted : boolean;
begin
  -- Decision for the next cycle, taken before this cycle's access changes
  -- any requester.
  enters := r_enters();
  leaves := e1_done();
  overlap := r_overlap();
  core_req := core_request();
  promoted := store.st = SB_COMMITTED & grant != DRAIN
              & (store.urgent | store.age = PROMOTE_AGE);
  next := NOBODY;
  if starts_hold() then
    next := NOBODY;
  elsif repair.st = R_REQ & grant != REPAIR then
    next := REPAIR;
  elsif dma.st = D_REQ & grant != DMA & dma.lost > 0 then
    next := DMA;
  elsif promoted then
    next := DRAIN;
  elsif core_req then
    next := CORE;
  elsif dma.st = D_REQ & grant != DMA then
    next := DMA;
  elsif store.st = SB_COMMITTED & grant != DRAIN then
    next := DRAIN;
  end;

  -- Access granted last cycle
  if holder != NOBODY then
    if grant != NOBODY then
      error "bank granted while a read-modify-write holds it";
    end;
    finish_hold();
  end;
  switch grant
  case CORE:
    if reads_bank(acc_e1) then
      if e1_blocked() then
        error "bank granted to a blocked access";
      end;
      if store.st != SB_EMPTY then
        error "core read overtook an older store";
      end;
      send(core_rsp);
      acc_e2 := acc_e1;
      undefine acc_e2.overlap;
      undefine acc_e2.wait;
    elsif acc_e1.op != A_NONE then
      error "bank granted to an access that reads nothing";
    end;
  case REPAIR:
    grant_repair();
  case DMA:
    grant_dma();
  case DRAIN:
    grant_drain();
  else
  end;

  -- E1 and R advance
  if leaves then
    if is_store(acc_e1) then
      if store.st != SB_EMPTY then
        error "store buffer overflow";
      end;
      store.st := SB_PEND;
      store.full := acc_e1.op = A_FULL;
      store.checked := acc_e1.op = A_FULL;
    end;
    clear_access(acc_e1);
  end;
  if enters then
    acc_e1 := acc_r;
    acc_e1.overlap := overlap;
    acc_e1.wait := 0;
    clear_access(acc_r);
  end;

  -- Requesters that lost the decision
  grant := next;
  if grant = DMA then
    undefine dma.lost;
    undefine dma.wait;
    undefine dma.age;
    undefine dma.span;
  end;
  if grant = REPAIR then undefine repair.wait; end;
  if dma.st = D_REQ & grant != DMA then
    -- Only a loss to the core or the drain promotes the beat.
    if dma.lost < 2 & (grant = CORE | grant = DRAIN) then
      dma.lost := dma.lost + 1;
    end;
    assert dma.wait < DMA_WAIT_MAX "data TCM DMA beat waited too long";
    dma.wait := dma.wait + 1;
  end;
  if grant = DRAIN then undefine store.wait; end;
  if store.st = SB_COMMITTED & grant != DRAIN then
    assert store.wait < DRAIN_WAIT_MAX "store drain waited too long";
    store.wait := store.wait + 1;
    if store.age < PROMOTE_AGE then store.age := store.age + 1; end;
  end;
  if repair.st = R_REQ & grant != REPAIR then
    assert repair.wait < REPAIR_WAIT_MAX "repair waited too long";
    repair.wait := repair.wait + 1;
  end;
  if core_req & grant != CORE then
    assert acc_e1.wait < CORE_WAIT_MAX "core access waited too long";
    acc_e1.wait := acc_e1.wait + 1;
  end;
end;

rule "program bank cycle"
  kind = PROGRAM_WORD & !responses_pending()
==>
begin
  if holder != NOBODY then
    finish_hold();
  elsif OLD_REPAIR_BEFORE_REPLAY & repair.st = R_REQ then
    grant_repair();
  elsif fetch.st = F_REQ & fetch.replay then
    send(fetch_rsp);
    fetch.st := F_WAIT;
    undefine fetch.wait;
    if repair.st = R_AFTER_FETCH then
      repair.st := R_REQ;
    end;
  elsif repair.st = R_REQ & (repair.for_fetch | OLD_PDMA_NO_AGE) then
    grant_repair();
  elsif !OLD_PDMA_NO_AGE & dma.st = D_REQ & dma.age = PDMA_AGE & !replay_active then
    -- An overdue beat ranks above the rewrite that a DMA read asked for.
    grant_dma();
  elsif repair.st = R_REQ then
    grant_repair();
  elsif dma.st = D_REQ & dma.lost = 2 & !replay_active then
    grant_dma();
  elsif fetch.st = F_REQ & fetch.redirect then
    send(fetch_rsp);
    fetch.st := F_WAIT;
  elsif dma.st = D_REQ & dma.lost = 1 & !replay_active then
    grant_dma();
  elsif fetch.st = F_REQ then
    send(fetch_rsp);
    fetch.st := F_WAIT;
  elsif dma.st = D_REQ & !replay_active then
    grant_dma();
  elsif (scrub = S_REQ | scrub = S_WRITE_REQ) & !replay_active then
    grant_scrub();
  end;
  count_losers();
end;

-- CORE, DATA WORD ONLY

ruleset op : op_t do
  rule "core access enters R"
    kind = DATA_WORD & acc_r.op = A_NONE & op != A_NONE
  ==>
  begin
    acc_r.op := op;
  end;
end;

rule "core read data"
  core_rsp.valid
==>
begin
  if !reads_bank(acc_e2) then
    error "core read data while not waiting";
  end;
  assert read_ok(core_rsp) "core load returned a stale value";
  if !readable(core_rsp.data) | core_rsp.data.ecc = CE then
    -- A replay or a trap takes the bundle, its entry and everything younger.
    if core_rsp.data.ecc = CE then
      start_repair(core_rsp.data, false);
    end;
    squash_core();
  elsif acc_e2.op = A_CHECK then
    if store.st != SB_PEND then
      error "check read of a store with no entry";
    end;
    store.checked := true;
  end;
  clear_access(acc_e2);
  clear_response(core_rsp);
end;

-- The half that a sub-word store replaces is chosen here, because only the
-- drain uses it.
ruleset urgent : boolean; side : side_t do
  rule "store commits"
    store.st = SB_PEND & store.checked & (!store.full | side = 0)
  ==>
  begin
    store.st := SB_COMMITTED;
    if !store.full then store.side := side; end;
    store.urgent := urgent;
    store.age := 0;
    store.wait := 0;
  end;
end;

-- DMA

ruleset side : side_t do
  rule "dma read beat"
    dma.st = D_IDLE & side = 0 & !(kind = PROGRAM_WORD & replay_active)
  ==>
  begin
    dma.st := D_REQ;
    dma.op := D_READ;
    dma.lost := 0;
    dma.wait := 0;
    dma.age := 0;
    dma.span := 0;
  end;

  rule "dma full write beat"
    dma.st = D_IDLE & side = 0 & !(kind = PROGRAM_WORD & replay_active)
  ==>
  begin
    dma.st := D_REQ;
    dma.op := D_FULL;
    dma.lost := 0;
    dma.wait := 0;
    dma.age := 0;
    dma.span := 0;
  end;

  rule "dma partial write beat"
    dma.st = D_IDLE & !(kind = PROGRAM_WORD & replay_active)
  ==>
  begin
    dma.st := D_REQ;
    dma.op := D_PART;
    dma.side := side;
    dma.lost := 0;
    dma.wait := 0;
    dma.age := 0;
    dma.span := 0;
  end;
end;

rule "dma read data"
  dma_rsp.valid
==>
begin
  if dma.st != D_WAIT then
    error "dma read data while not waiting";
  end;
  assert read_ok(dma_rsp) "dma read returned a stale value";
  if dma_rsp.data.ecc = CE then
    start_repair(dma_rsp.data, false);
  elsif !readable(dma_rsp.data) then
    errirq := true;
  end;
  dma.st := D_IDLE;
  undefine dma.op;
  undefine dma.lost;
  undefine dma.wait;
  undefine dma.age;
  undefine dma.span;
  clear_response(dma_rsp);
end;

-- FETCH, PROGRAM WORD ONLY

ruleset redirect : boolean do
  rule "fetch request"
    kind = PROGRAM_WORD & fetch.st = F_IDLE
  ==>
  begin
    fetch.st := F_REQ;
    fetch.redirect := redirect;
    fetch.replay := false;
  end;
end;

rule "fetch data"
  fetch_rsp.valid
==>
begin
  if fetch.st != F_WAIT then
    error "fetch data while not fetching";
  end;
  if fetch.replay then
    -- The fetch buffer puts the corrected word kept from D in place of a
    -- word that still shows the error.
    if fetch_rsp.data.ecc = CE then
      fetch_rsp.data := fetch.kept;
      fetch_rsp.data.ecc := CLEAN;
    end;
    assert read_ok(fetch_rsp) | fetch_rsp.data = fetch.kept
      "replayed fetch returned neither the fetched nor the last written word";
    replay_active := false;
    fetch.st := F_IDLE;
    undefine fetch.redirect;
    fetch.replay := false;
    undefine fetch.kept;
  elsif fetch_rsp.data.ecc = CE then
    assert read_ok(fetch_rsp) "fetch returned a stale value";
    fetch.st := F_TO_COMMIT;
    fetch.kept := fetch_rsp.data;
    fetch.kept.ecc := CLEAN;
    start_repair(fetch_rsp.data, true);
  else
    assert read_ok(fetch_rsp) "fetch returned a stale value";
    fetch.st := F_IDLE;
    undefine fetch.redirect;
  end;
  clear_response(fetch_rsp);
end;

rule "bundle with a fetch error reaches C"
  fetch.st = F_TO_COMMIT
==>
begin
  replay_active := true;
  fetch.st := F_REQ;
  fetch.redirect := true;
  fetch.replay := true;
  fetch.wait := 0;
  if repair.st = R_PENDING & repair.for_fetch then
    repair.wait := 0;
    if OLD_REPAIR_BEFORE_REPLAY then
      repair.st := R_REQ;
    else
      repair.st := R_AFTER_FETCH;
    end;
  end;
end;

rule "error reaches commit"
  repair.st = R_PENDING & !repair.for_fetch
==>
begin
  repair.st := R_REQ;
  repair.wait := 0;
end;

-- SCRUBBER

rule "scrubber reads next word"
  scrub = S_IDLE & kind = PROGRAM_WORD
==>
begin
  scrub := S_REQ;
end;

-- UPSETS

rule "single-bit upset"
  upsets < MAX_UPSETS
==>
begin
  upsets := upsets + 1;
  switch mem.ecc
  case CLEAN:
    mem.ecc := CE;
  case CE:
    mem.lo := GARBAGE;
    mem.hi := GARBAGE;
    mem.ecc := UE;
  else
    -- Poison with one more flip, or a double error, stays uncorrectable.
  end;
end;

-- START

ruleset k : kind_t do
  startstate "reset"
  begin
    kind := k;
    mem.lo := INITIAL_VALUE;
    mem.hi := INITIAL_VALUE;
    mem.ecc := CLEAN;
    ghost := mem;
    upsets := 0;
    errirq := false;
    holder := NOBODY;
    undefine held;
    grant := NOBODY;
    clear_access(acc_r);
    clear_access(acc_e1);
    clear_access(acc_e2);
    clear_response(core_rsp);
    clear_store();
    dma.st := D_IDLE;
    clear_response(dma_rsp);
    scrub := S_IDLE;
    undefine scrub_kept;
    repair.st := R_IDLE;
    fetch.st := F_IDLE;
    fetch.replay := false;
    clear_response(fetch_rsp);
    replay_active := false;
  end;
end;

-- PROPERTIES

invariant "no write lost and no stale repair"
  readable(mem) -> (mem.lo = ghost.lo & mem.hi = ghost.hi);

invariant "poison is always signalled"
  mem.ecc = POISON -> errirq;

