-- One data TCM bank word or one program TCM word with every requester of its
-- arbiter, one clock per "cycle" rule. A word holds two halves (a partial
-- write replaces one) with an abstract code state. It leaves out more than
-- one store-buffer entry and more than two upsets per run, and promotes a
-- drain and makes a program TCM beat overdue after 2 cycles against 8 in the
-- design, so its wait bounds hold for those sizes only.

const
  MAX_UPSETS : 2;
  PROMOTE_AGE : 2;
  DMA_WAIT_MAX : 4;        -- data TCM beat, cycles waiting for the bank
  PDMA_WAIT_MAX : 4;       -- program TCM beat, outside a replay
  PDMA_AGE : 2;            -- program TCM beat overdue after this wait
  PDMA_SPAN_MAX : 5;       -- program TCM beat, replays included
  DRAIN_WAIT_MAX : 9;
  CORE_WAIT_MAX : 9;
  REPAIR_WAIT_MAX : 2;
  REWRITE_WAIT_MAX : 4;    -- program TCM repair asked for by a DMA read
  REPLAY_FETCH_WAIT_MAX : 1;

  -- Earlier rules, kept so that the checks can be shown to catch them.
  OLD_SCRUB_NO_HOLD : false;
  OLD_REPAIR_KEPT_DATA : false;
  OLD_RMW_NO_POISON : false;
  OLD_REPAIR_BEFORE_REPLAY : false;
  OLD_PDMA_NO_AGE : false;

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

  core_t : record
    st : enum { C_IDLE, C_REQ, C_WAIT };
    check : boolean;       -- the check read of a sub-word store
    side : side_t;
    wait : 0..CORE_WAIT_MAX;
  end;

  store_t : record
    st : enum { SB_EMPTY, SB_PEND, SB_COMMITTED, SB_HELD };
    full : boolean;
    side : side_t;
    urgent : boolean;      -- buffer full
    age : 0..PROMOTE_AGE;
    wait : 0..DRAIN_WAIT_MAX;
  end;

  dma_t : record
    st : enum { D_IDLE, D_REQ, D_WAIT, D_HELD };
    op : enum { D_READ, D_FULL, D_PART };
    side : side_t;
    lost : 0..2;
    wait : 0..PDMA_WAIT_MAX;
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
  core : core_t;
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
  elsif mem.ecc = CE then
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
  store.wait := 0;
  if store.full then
    held := mem;
    merge_write(true, 0, STORE_VALUE);
    undefine held;
    store.st := SB_EMPTY;
    undefine store.full;
    undefine store.side;
    undefine store.urgent;
    undefine store.age;
    undefine store.wait;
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
    store.st := SB_EMPTY;
    undefine store.full;
    undefine store.side;
    undefine store.urgent;
    undefine store.age;
    undefine store.wait;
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
    mem := held;
    mem.ecc := CLEAN;
    repair.st := R_IDLE;
    undefine repair.kept;
    undefine repair.for_fetch;
  else
    error "bank held by a requester that cannot hold it";
  end;
  release_bank();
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
  if store.st = SB_COMMITTED then
    assert store.wait < DRAIN_WAIT_MAX "store drain waited too long";
    store.wait := store.wait + 1;
    if store.age < PROMOTE_AGE then store.age := store.age + 1; end;
  end;
  if core.st = C_REQ then
    assert core.wait < CORE_WAIT_MAX "core access waited too long";
    core.wait := core.wait + 1;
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
var promoted : boolean;
begin
  promoted := store.st = SB_COMMITTED & (store.urgent | store.age = PROMOTE_AGE);
  if holder != NOBODY then
    finish_hold();
  elsif repair.st = R_REQ then
    grant_repair();
  elsif dma.st = D_REQ & dma.lost > 0 then
    grant_dma();
  elsif promoted then
    grant_drain();
  elsif core.st = C_REQ then
    send(core_rsp);
    core.st := C_WAIT;
    undefine core.wait;
  elsif dma.st = D_REQ then
    grant_dma();
  elsif store.st = SB_COMMITTED then
    grant_drain();
  elsif scrub = S_REQ | scrub = S_WRITE_REQ then
    grant_scrub();
  end;
  count_losers();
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

ruleset check : boolean; side : side_t do
  rule "core access enters E1"
    kind = DATA_WORD & core.st = C_IDLE & store.st = SB_EMPTY
    & (check | side = 0)
  ==>
  begin
    core.st := C_REQ;
    core.check := check;
    if check then core.side := side; end;
    core.wait := 0;
  end;
end;

rule "core read data"
  core_rsp.valid
==>
begin
  if core.st != C_WAIT then
    error "core read data while not waiting";
  end;
  assert read_ok(core_rsp) "core load returned a stale value";
  if core_rsp.data.ecc = CE then
    start_repair(core_rsp.data, false);
  elsif core.check & core_rsp.data.ecc = CLEAN then
    store.st := SB_PEND;
    store.full := false;
    store.side := core.side;
  end;
  core.st := C_IDLE;
  undefine core.check;
  undefine core.side;
  clear_response(core_rsp);
end;

rule "core full-word store executes"
  kind = DATA_WORD & core.st = C_IDLE & store.st = SB_EMPTY
==>
begin
  store.st := SB_PEND;
  store.full := true;
end;

ruleset urgent : boolean do
  rule "store commits"
    store.st = SB_PEND
  ==>
  begin
    store.st := SB_COMMITTED;
    store.urgent := urgent;
    store.age := 0;
    store.wait := 0;
  end;
end;

rule "store squashed"
  store.st = SB_PEND
==>
begin
  store.st := SB_EMPTY;
  undefine store.full;
  undefine store.side;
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
  scrub = S_IDLE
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
    core.st := C_IDLE;
    clear_response(core_rsp);
    store.st := SB_EMPTY;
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
