-- The F1 to C pipeline of one fixed loop program, one clock per "cycle"
-- rule. To finish within five minutes it leaves out bundles longer than one
-- syllable (a line holds two, so no bundle crosses a line or straddles a
-- loop end), a fetch buffer deeper than two lines, values beyond modulo 2
-- (one scalar register and one accumulator carry the data), more than one
-- store in the store buffer, counts above 2 and MTC, and allows per run one
-- E1 hold, one interrupt or one halt request, one front-end count upset and
-- two errors, the second only during a replay. A taken transfer sends its
-- redirect in its first ready cycle in R, also during the E1 hold, and a flag
-- kept with the R bundle stops a second one. A one-bundle buffer sits between
-- D and R, and C's squash, restart PC and replay leave from flops, so they
-- act in the cycle after the decision.
--
-- Program (PC in syllables, LEn is an exclusive end):
--   0  LOOPI 1, N1, body 1..4       LS1 = 1, LE1 = 5
--   1  LOOPI 0, N0, body 2 or 2..4  LS0 = 2, LE0 = 3 or 5
--   2  BR to 3 (either way), x = x + 1, MAC
--   3  load x = x + 1, MAC
--   4  x = x + 1, MAC, store
--   5  J 0
--   6  RFT (trap vector)
--   7  NOP

const
  NPC : 8;
  TVEC : 6;
  BUF : 2;
  MAXCNT : 2;
  MAX_ERRORS : 2;
  MAX_HOLDS : 1;
  REPLAY_MAX : 9;          -- cycles from detection to the replayed commit

  -- Earlier rules, kept so that the checks can be shown to catch them.
  OLD_E1_NO_RECAPTURE : false;
  OLD_E2_FILE_ONLY : false;
  OLD_REDIRECT_KEEPS_COUNTS : false;
  OLD_FETCH_LOOP_ANY_ENTRY : false;
  OLD_NO_MISS_RESTART : false;
  OLD_NO_PC_CHECK : false;
  OLD_HOLD_UNTIL_COMMIT : false;
  OLD_REDIRECT_AT_ISSUE : false;
  OLD_SENT_SET_WINS : false;
  OLD_SQUASH_NO_MASK : false;

type
  pc_t : 0..NPC-1;
  end_t : 0..NPC;
  line_t : 0..NPC/2-1;
  cnt_t : 0..MAXCNT;
  val_t : 0..2;            -- 2 marks a value that was not available
  event_t : enum { EV_NONE, EV_CE, EV_PARITY, EV_UE };

  fetch_line_t : record
    v : boolean;
    line : line_t;
  end;

  loops_t : record
    ls0 : pc_t;
    le0 : end_t;
    ls1 : pc_t;
    le1 : end_t;
  end;

  counts_t : record
    c0 : cnt_t;
    c1 : cnt_t;
  end;

  stage_t : record
    v : boolean;
    pc : pc_t;
    nxt : pc_t;            -- successor the front end or R chose
    back : boolean;        -- aligner looped back after it
    tk : boolean;          -- takes a control transfer
    xr : val_t;            -- x seen in R by the branch
    xop : val_t;           -- x operand captured in E1
    xv : val_t;            -- x result
    ab : val_t;            -- accumulator value the MAC added to
  end;

var
  -- program constants
  n0 : cnt_t;
  n1 : cnt_t;
  le0_prog : end_t;

  -- front end
  fpc : pc_t;              -- next fetch address
  f2 : fetch_line_t;
  buf : array [0..BUF-1] of fetch_line_t;
  fe_loops : loops_t;
  fetch_cnt : counts_t;
  apc : pc_t;              -- aligner PC
  align_cnt : counts_t;

  -- pipeline
  dr : stage_t;            -- buffer between D and R
  r : stage_t;
  r_cnt : counts_t;
  r_sent : boolean;        -- the bundle in R has sent its redirect
  e1 : stage_t;
  e2 : stage_t;
  e3 : stage_t;
  c : stage_t;

  -- committed state
  cm_pc : pc_t;
  cm_loops : loops_t;
  cm_cnt : counts_t;
  cm_x : 0..1;
  cm_acc : 0..1;
  cm_ie : boolean;
  cm_pie : boolean;
  cm_epc : pc_t;
  in_trap_entry : boolean;
  halted : boolean;
  fatal : boolean;
  stores_pending : 0..3;   -- uncommitted store-buffer entries

  -- squash flop and restart PC
  squash_q : boolean;
  restart_q : pc_t;

  -- replay and events
  replay_active : boolean;
  replay_pc : pc_t;
  replay_cycles : 0..REPLAY_MAX;
  replay_disturbed : boolean;
  errors : 0..MAX_ERRORS;
  holds : 0..MAX_HOLDS;
  irq_pending : boolean;
  irq_used : boolean;
  halt_pending : boolean;
  halt_used : boolean;
  fe_upset : boolean;      -- a front-end count was flipped

-- PROGRAM

function writes_x(pc : pc_t) : boolean;
begin
  return pc = 2 | pc = 3 | pc = 4;
end;

function is_mac(pc : pc_t) : boolean;
begin
  return pc = 2 | pc = 3 | pc = 4;
end;

function is_store(pc : pc_t) : boolean;
begin
  return pc = 4;
end;

-- stage in which x from this bundle is first available (2 E2, 4 C)
function x_avail(pc : pc_t) : 0..4;
begin
  if pc = 3 then return 4; else return 2; end;
end;

function line_of(pc : pc_t) : line_t;
begin
  return pc / 2;
end;

function wrap(e : end_t) : pc_t;
begin
  if e = NPC then return 0; else return e; end;
end;

function inc(v : val_t) : val_t;
begin
  if v = 2 then return 2; else return 1 - v; end;
end;

-- LOOP RULE

-- Successor of a bundle ending at e that takes no transfer, with the count
-- updates, for any copy of the loop state.
procedure loop_step(e : end_t; l : loops_t; var k : counts_t;
                    var nxt : pc_t; var back : boolean);
begin
  back := false;
  nxt := wrap(e);
  if e = l.le0 & k.c0 >= 1 then
    if k.c0 > 1 then
      k.c0 := k.c0 - 1;
      nxt := l.ls0;
      back := true;
    else
      k.c0 := 0;
    end;
  end;
  if !back & e = l.le1 & k.c1 >= 1 then
    if k.c1 > 1 then
      k.c1 := k.c1 - 1;
      nxt := l.ls1;
      back := true;
    else
      k.c1 := 0;
    end;
  end;
end;

-- FORWARDING

-- Stage 1 to 4 (E1 to C) of the nearest bundle older than stage s that
-- writes x, or 0.
function x_producer(s : 0..4) : 0..4;
begin
  if s < 1 & e1.v then if writes_x(e1.pc) then return 1; end; end;
  if s < 2 & e2.v then if writes_x(e2.pc) then return 2; end; end;
  if s < 3 & e3.v then if writes_x(e3.pc) then return 3; end; end;
  if s < 4 & c.v then if writes_x(c.pc) then return 4; end; end;
  return 0;
end;

function stage_x(s : 1..4) : val_t;
begin
  switch s
  case 1: return e1.xv;
  case 2: return e2.xv;
  case 3: return e3.xv;
  else return c.xv;
  end;
end;

function stage_pc(s : 1..4) : pc_t;
begin
  switch s
  case 1: return e1.pc;
  case 2: return e2.pc;
  case 3: return e3.pc;
  else return c.pc;
  end;
end;

-- x as forwarded to a consumer in stage s: the producer's value once it is
-- available, 2 before that, or the file (as before this cycle's commit) when
-- no producer is in flight.
function x_seen(s : 0..4; file : val_t) : val_t;
var p : 0..4;
begin
  p := x_producer(s);
  if p = 0 then return file; end;
  if p >= x_avail(stage_pc(p)) then return stage_x(p); end;
  return 2;
end;

-- The accumulator producer of the MAC in E2 sits in C.
function mac_producer_in_c() : boolean;
begin
  if e3.v then if is_mac(e3.pc) then return false; end; end;
  if c.v then return is_mac(c.pc); end;
  return false;
end;

-- SQUASH AND RESTART

procedure clear_stage(var st : stage_t);
begin
  undefine st;
  st.v := false;
end;

procedure clear_front();
begin
  f2.v := false;
  undefine f2.line;
  for i : 0..BUF-1 do
    buf[i].v := false;
    undefine buf[i].line;
  end;
end;

procedure squash(restart : pc_t);
begin
  clear_front();
  clear_stage(dr);
  clear_stage(r);
  r_sent := false;
  clear_stage(e1);
  clear_stage(e2);
  clear_stage(e3);
  clear_stage(c);
  stores_pending := 0;
  fpc := restart;
  apc := restart;
  fe_loops := cm_loops;
  fetch_cnt := cm_cnt;
  align_cnt := cm_cnt;
  r_cnt := cm_cnt;
end;

-- C decides, the squash flop acts in the next cycle.
procedure request_squash(restart : pc_t);
begin
  squash_q := true;
  restart_q := restart;
end;

procedure trap_entry(pc : pc_t);
begin
  if in_trap_entry then
    fatal := true;
    halted := true;
  end;
  cm_epc := pc;
  cm_pie := cm_ie;
  cm_ie := false;
  in_trap_entry := true;
  cm_pc := TVEC;
  request_squash(TVEC);
end;

-- COMMIT

-- Apply every effect of the bundle in C and its architectural successor,
-- derived from committed state only.
procedure commit_bundle();
var k : counts_t;
var nxt : pc_t;
var back : boolean;
begin
  assert c.pc = cm_pc "a bundle committed out of program order";
  if c.pc = 2 then
    assert c.xr = cm_x "branch operand differs from the committed value";
  end;
  if writes_x(c.pc) then
    assert c.xop = cm_x "x operand differs from the committed value";
    cm_x := c.xv;
  end;
  if is_mac(c.pc) then
    assert c.ab = cm_acc "accumulate started from a stale value";
    cm_acc := inc(c.ab);
  end;
  if is_store(c.pc) then
    stores_pending := stores_pending - 1;
  end;
  in_trap_entry := false;

  k := cm_cnt;
  switch c.pc
  case 0:
    cm_loops.ls1 := 1;
    cm_loops.le1 := 5;
    cm_cnt.c1 := n1;
    if n1 = 0 then cm_pc := 5; else cm_pc := 1; end;
  case 1:
    cm_loops.ls0 := 2;
    cm_loops.le0 := le0_prog;
    cm_cnt.c0 := n0;
    if n0 = 0 then cm_pc := wrap(le0_prog); else cm_pc := 2; end;
  case 5:
    cm_pc := 0;
  case 6:
    cm_pc := cm_epc;
    cm_ie := cm_pie;
  else
    if c.tk then
      cm_pc := 3;
    else
      loop_step(c.pc + 1, cm_loops, k, nxt, back);
      cm_cnt := k;
      cm_pc := nxt;
    end;
  end;
end;

-- C resolves its bundle in this priority. Every outcome that squashes leaves
-- through the squash flop.
procedure decide_c(ev : event_t);
begin
  if ev = EV_PARITY | (c.pc != cm_pc & !OLD_NO_PC_CHECK) then
    assert ev = EV_PARITY | fe_upset "front end chose a wrong successor";
    request_squash(cm_pc);
  elsif ev = EV_CE then
    if !replay_active then
      replay_active := true;
      replay_pc := c.pc;
      replay_cycles := 0;
      replay_disturbed := false;
    end;
    request_squash(cm_pc);
  elsif ev = EV_UE then
    if replay_active then
      if !OLD_HOLD_UNTIL_COMMIT then
        replay_active := false;
        undefine replay_pc;
        undefine replay_cycles;
      end;
    end;
    trap_entry(c.pc);
  elsif halt_pending & !replay_active then
    halt_pending := false;
    halted := true;
    request_squash(cm_pc);
  elsif irq_pending & cm_ie & !replay_active then
    irq_pending := false;
    trap_entry(c.pc);
  else
    if replay_active then
      assert c.pc = replay_pc "the interrupt and halt hold outlived the replay";
      replay_active := false;
      undefine replay_pc;
      undefine replay_cycles;
    end;
    commit_bundle();
    if c.pc = 6 then
      request_squash(cm_pc);
    end;
  end;
end;

-- CLOCK

ruleset ev : event_t; hold : boolean; taken : boolean do
rule "cycle"
  (!halted | squash_q)
  & (ev = EV_NONE | (errors < MAX_ERRORS & c.v & (errors = 0 | replay_active)))
  & (!hold | (holds < MAX_HOLDS & e1.v & !squash_q))
  & (!taken | (r.v & r.pc = 2 & !r_sent & !squash_q))
==>
var old_c : stage_t;
var old_e3 : stage_t;
var old_e2 : stage_t;
var squashed : boolean;
var restart : pc_t;
var stop_d : boolean;
var bundle : stage_t;
var redirect : boolean;
var ready : boolean;
var setup : 0..2;         -- loop level 1, or level 0, set up by the bundle in R
var target : pc_t;
var issue : boolean;
var p : 0..4;
var k : counts_t;
var nxt : pc_t;
var back : boolean;
var took : boolean;
var e : end_t;
var count : 0..BUF;
var acc_read : val_t;
var issued : stage_t;
var file_x : val_t;
var file_acc : val_t;
begin
  file_x := cm_x;
  file_acc := cm_acc;
  old_c := c;
  old_e3 := e3;
  old_e2 := e2;
  squashed := false;
  if ev != EV_NONE then
    errors := errors + 1;
    -- An error on the bundle that the squash flop masks changes nothing.
    if replay_active & !squash_q then replay_disturbed := true; end;
  end;
  if hold then holds := holds + 1; end;

  -- COMMIT STAGE, masked while the squash flop acts
  if squash_q then
    restart := restart_q;
    squash_q := false;
    undefine restart_q;
    if OLD_SQUASH_NO_MASK & c.v then
      decide_c(ev);
    end;
    squash(restart);
    squashed := true;
  elsif c.v then
    decide_c(ev);
  end;

  if replay_active & !hold then
    assert replay_disturbed | replay_cycles < REPLAY_MAX
      "replayed bundle committed too late";
    if replay_cycles < REPLAY_MAX then
      replay_cycles := replay_cycles + 1;
    end;
  end;

  if !squashed then
    -- E1 OPERAND CAPTURE, every cycle a bundle sits in E1
    if e1.v then
      if writes_x(e1.pc) then
        p := x_producer(1);
        if p != 0 then
          if p >= x_avail(stage_pc(p)) then
            if hold & OLD_E1_NO_RECAPTURE then
              -- the forward is used only in the cycle it is seen
            else
              e1.xop := stage_x(p);
            end;
          end;
        end;
      end;
    end;

    -- E2 ACCUMULATOR READ, from C when its producer is there
    if mac_producer_in_c() & !OLD_E2_FILE_ONLY then
      acc_read := inc(c.ab);
    else
      acc_read := file_acc;
    end;

    -- R STALL, REDIRECT AND ISSUE
    -- The redirect leaves when the operands are ready, once per bundle in
    -- R, and does not wait for the E1 hold.
    ready := false;
    redirect := false;
    took := false;
    setup := 0;
    if r.v then
      ready := true;
      p := x_producer(0);
      if p != 0 & writes_x(r.pc) then
        -- an E1 consumer needs the producer available one stage on
        if p + 1 < x_avail(stage_pc(p)) then ready := false; end;
      end;
      if p != 0 & r.pc = 2 then
        if p < x_avail(stage_pc(p)) then ready := false; end;
      end;
    end;
    issue := ready & !hold;
    if ready then
      switch r.pc
      case 0:
        took := true;
        setup := 1;
        if n1 = 0 then target := 5; else target := 1; end;
      case 1:
        took := true;
        setup := 2;
        if n0 = 0 then target := wrap(le0_prog); else target := 2; end;
      case 2:
        took := taken | r_sent;
        target := 3;
      case 5:
        took := true;
        target := 0;
      else
      end;
    end;
    if took & !r_sent & (issue | !OLD_REDIRECT_AT_ISSUE) then
      redirect := true;
    end;
    if issue then
      issued := r;
      undefine issued.nxt;
      undefine issued.back;
      if writes_x(r.pc) then
        issued.xop := x_seen(0, file_x);
      end;
      if r.pc = 2 then
        issued.xr := x_seen(0, file_x);
      end;
    end;

    -- E3 TO C, the accumulate takes the value in C when its producer is there
    c := old_e3;
    if c.v then
      if is_mac(c.pc) & old_c.v then
        if is_mac(old_c.pc) then
          c.ab := inc(old_c.ab);
        end;
      end;
    end;

    -- E2 TO E3
    e3 := old_e2;
    if e3.v then
      if is_mac(e3.pc) then
        e3.ab := acc_read;
      end;
    end;

    -- E1 TO E2, or a bubble while E1 holds
    if hold then
      clear_stage(e2);
    else
      e2 := e1;
      if e2.v then
        if writes_x(e2.pc) then
          e2.xv := inc(e2.xop);
        end;
        if is_store(e2.pc) then
          stores_pending := stores_pending + 1;
        end;
      end;
      clear_stage(e1);
    end;

    -- R TO E1, the R count moves only here
    if issue then
      e1 := issued;
      e1.tk := took;
      switch setup
      case 1:
        r_cnt.c1 := n1;
      case 2:
        r_cnt.c0 := n0;
      else
        if !took then
          k := r_cnt;
          loop_step(r.pc + 1, fe_loops, k, nxt, back);
          r_cnt := k;
          assert fe_upset | (back = r.back & nxt = r.nxt)
            "aligner and R disagree on a loop-back";
        end;
      end;
      clear_stage(r);
      r_sent := OLD_SENT_SET_WINS & redirect;
    elsif redirect then
      r_sent := true;
    end;

    if redirect then
      -- A redirect reloads fetch and the aligner from the R counts, with
      -- the new loop of a setup, as if its bundle issued now.
      clear_front();
      clear_stage(dr);
      apc := target;
      fpc := target;
      k := r_cnt;
      if setup = 1 then
        fe_loops.ls1 := 1;
        fe_loops.le1 := 5;
        k.c1 := n1;
      elsif setup = 2 then
        fe_loops.ls0 := 2;
        fe_loops.le0 := le0_prog;
        k.c0 := n0;
      end;
      if !OLD_REDIRECT_KEEPS_COUNTS then
        fetch_cnt := k;
        align_cnt := k;
      end;
    else
      -- D/R BUFFER TO R
      -- D stops on the full flag as it was at the start of the cycle.
      stop_d := dr.v;
      if !r.v & dr.v then
        r := dr;
        clear_stage(dr);
      end;

      -- D INTO R, or into the buffer when R keeps its bundle
      if !stop_d & buf[0].v then
        if buf[0].line = line_of(apc) then
          undefine bundle;
          bundle.v := true;
          bundle.pc := apc;
          bundle.tk := false;
          k := align_cnt;
          loop_step(apc + 1, fe_loops, k, nxt, back);
          align_cnt := k;
          bundle.nxt := nxt;
          bundle.back := back;
          if r.v then
            dr := bundle;
          else
            r := bundle;
          end;
          if back | line_of(nxt) != buf[0].line | nxt <= apc then
            for i : 0..BUF-2 do
              buf[i] := buf[i+1];
            end;
            buf[BUF-1].v := false;
            undefine buf[BUF-1].line;
          end;
          apc := nxt;
        else
          -- The head line is not where the aligner is going.
          assert fe_upset | OLD_NO_MISS_RESTART "fetch went a different way";
          if !OLD_NO_MISS_RESTART then
            clear_front();
            fpc := apc;
            fetch_cnt := align_cnt;
          end;
        end;
      end;

      -- F2 DATA INTO THE BUFFER
      if f2.v then
        for i : 0..BUF-1 do
          if f2.v & !buf[i].v then
            buf[i] := f2;
            f2.v := false;
          end;
        end;
        assert !f2.v "fetch buffer overflow";
        undefine f2.line;
      end;
    end;

    -- F1 REQUEST, the redirect target in a redirect cycle
    count := 0;
    for i : 0..BUF-1 do
      if buf[i].v then count := count + 1; end;
    end;
    if count < BUF & !f2.v then
      f2.v := true;
      f2.line := line_of(fpc);
      k := fetch_cnt;
      nxt := wrap((line_of(fpc) + 1) * 2);
      back := false;
      for b : 0..1 do
        e := line_of(fpc) * 2 + b + 1;
        if !back & (e - 1 >= fpc | OLD_FETCH_LOOP_ANY_ENTRY) then
          loop_step(e, fe_loops, k, nxt, back);
          if !back then nxt := wrap((line_of(fpc) + 1) * 2); end;
        end;
      end;
      fetch_cnt := k;
      fpc := nxt;
    end;
  end;
end;
end;

-- EVENTS

rule "interrupt line rises"
  !irq_used & !halt_used
==>
begin
  irq_used := true;
  irq_pending := true;
end;

rule "halt request"
  !halt_used & !halted & !irq_used
==>
begin
  halt_used := true;
  halt_pending := true;
end;

rule "run request"
  halted & !fatal & !squash_q
==>
begin
  halted := false;
  squash(cm_pc);
end;

ruleset which : 0..2 do
  rule "front-end count upset"
    !fe_upset & !halted
  ==>
  begin
    fe_upset := true;
    switch which
    case 0: fetch_cnt.c0 := (fetch_cnt.c0 + 1) % (MAXCNT + 1);
    case 1: align_cnt.c0 := (align_cnt.c0 + 1) % (MAXCNT + 1);
    else r_cnt.c0 := (r_cnt.c0 + 1) % (MAXCNT + 1);
    end;
  end;
end;

rule "reset after a fatal halt"
  fatal
==>
begin
  fatal := false;
  halted := false;
  in_trap_entry := false;
  cm_ie := true;
  cm_pc := 0;
  cm_loops.ls0 := 0;
  cm_loops.le0 := 0;
  cm_loops.ls1 := 0;
  cm_loops.le1 := 0;
  cm_cnt.c0 := 0;
  cm_cnt.c1 := 0;
  replay_active := false;
  undefine replay_pc;
  undefine replay_cycles;
  r_sent := false;
  squash_q := false;
  undefine restart_q;
  squash(0);
end;

-- START

ruleset a : cnt_t; b : 1..MAXCNT; short : boolean do
  startstate "reset and run"
  begin
    n0 := a;
    n1 := b;
    if short then le0_prog := 3; else le0_prog := 5; end;
    cm_pc := 0;
    cm_loops.ls0 := 0;
    cm_loops.le0 := 0;
    cm_loops.ls1 := 0;
    cm_loops.le1 := 0;
    cm_cnt.c0 := 0;
    cm_cnt.c1 := 0;
    cm_x := 0;
    cm_acc := 0;
    cm_ie := true;
    cm_pie := false;
    cm_epc := 0;
    in_trap_entry := false;
    halted := false;
    fatal := false;
    replay_active := false;
    undefine replay_pc;
    undefine replay_cycles;
    replay_disturbed := false;
    errors := 0;
    holds := 0;
    irq_pending := false;
    irq_used := false;
    halt_pending := false;
    halt_used := false;
    fe_upset := false;
    r_sent := false;
    squash_q := false;
    undefine restart_q;
    squash(0);
  end;
end;

-- PROPERTIES

-- A bundle that C squashed leaves its entry until the squash flop acts.
invariant "uncommitted stores match the stores in flight"
  squash_q
  | stores_pending
  = (e2.v ? (is_store(e2.pc) ? 1 : 0) : 0)
  + (e3.v ? (is_store(e3.pc) ? 1 : 0) : 0)
  + (c.v ? (is_store(c.pc) ? 1 : 0) : 0);

liveness "a bundle keeps reaching C"
  c.v;
