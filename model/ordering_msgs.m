-- message model of port writes and reads, the hazard table, the scrubber,
-- stored injection, spare-row repair and the retention handshake of one bank
-- with two words

const
  NWORD: 2;
  HAZ: 2;
  NPORT: 1;
  SPARES: 1;
  PEND_N: 1;

  -- parts of the model
  INJECT: true;
  REPAIR: false;
  HARD_FAULTS: true;

  -- design-review fixes, each switched off in one check run
  INTAKE_RUNNING_ONLY: true;
  DRAIN_WAITS_LANES: true;
  DENY_UNFINISHED_PASS: true;
  DENY_QACTIVE: true;
  DENY_STORED_FAULT: true;
  WITHDRAW_IN_DRAIN: true;

  -- repair rules, each switched off in one check run
  REPAIR_LOCKS: true;
  INSTALL_AT_WRITE: true;
  DENY_REPAIR: true;
  HELD_IS_WORK: true;
  RESERVE_AT_ACCEPT: true;

type
  word_t: scalarset(NWORD);
  idx_t: 0..NWORD;
  haz_t: 0..HAZ-1;
  port_t: 0..NPORT-1;
  spare_t: 0..SPARES-1;
  spare_idx_t: 0..SPARES;
  pend_idx_t: 0..PEND_N-1;

  wst_t: enum { W_IDLE, W_BANKQ, W_INTAKE, W_RMW };
  rst_t: enum { R_IDLE, R_BANKQ, R_LANE };
  sst_t: enum { S_IDLE, S_BANKQ, S_LANE };
  ist_t: enum { I_IDLE, I_INTAKE, I_RMW };
  src_t: enum { SRC_PORT0, SRC_SCRUB, SRC_INJECT, SRC_REPAIR };
  phase_t: enum { H_READQ, H_LANE, H_WRITEQ };
  -- qdeny marks the denying variants of pass and run
  pwr_t: enum { PS_STOPPED, PS_PASS, PS_RUN, PS_DRAIN, PS_RETAINED };
  -- installed: the remap entry is valid
  spst_t: enum { SP_FREE, SP_RESERVED, SP_INSTALLED };

  wstream_t: record
    st: wst_t;
    word: word_t;
    trk: boolean;
  end;

  rstream_t: record
    st: rst_t;
    word: word_t;
    must_see: boolean;
  end;

  scrub_t: record
    st: sst_t;
    word: word_t;
  end;

  pend_t: record
    valid: boolean;
    word: word_t;
  end;

  inj_t: record
    st: ist_t;
    word: word_t;
  end;

  hentry_t: record
    valid: boolean;
    word: word_t;
    src: src_t;
    phase: phase_t;
    snap: boolean;
    spare: spare_t;
  end;

  -- record of a spare with its remap entry; has is the ghost data
  spare_rec_t: record
    st: spst_t;
    word: word_t;
    has: boolean;
  end;

  -- automatic repair request being checked
  check_t: record
    valid: boolean;
    word: word_t;
  end;

  prep_t: record
    valid: boolean;
    word: word_t;
    spare: spare_t;
    cmd: boolean;
  end;

  retire_t: record
    valid: boolean;
    word: word_t;
    spare: spare_t;
  end;

var
  wr: array[port_t] of wstream_t;
  rd: rstream_t;
  scr: scrub_t;
  wbq: pend_t;
  inj: inj_t;
  haz: array[haz_t] of hentry_t;

  -- repair
  sp: array[spare_t] of spare_rec_t;
  rq: check_t;
  pend: array[pend_idx_t] of prep_t;
  retiring: retire_t;

  -- bank power control
  ps: pwr_t;
  qreqn_pin: boolean;
  qreqn: boolean;
  qacceptn: boolean;
  qdeny: boolean;
  pass_active: boolean;
  pass_idx: idx_t;

  -- ghost tracked write
  trk_set: boolean;
  trk_word: word_t;
  trk_done: boolean;
  trk_b: boolean;
  mem_has: boolean;

  -- no new requests and no new retention request from here on
  quiet: boolean;

function holds_lock(i: haz_t): boolean;
begin
  return haz[i].valid & (haz[i].src != SRC_REPAIR | REPAIR_LOCKS);
end;

function locked(w: word_t): boolean;
begin
  for i: haz_t do
    if holds_lock(i) & haz[i].word = w then
      return true;
    end;
  end;
  return false;
end;

function table_empty(): boolean;
begin
  for i: haz_t do
    if haz[i].valid then
      return false;
    end;
  end;
  return true;
end;

function table_full(): boolean;
begin
  for i: haz_t do
    if !haz[i].valid then
      return false;
    end;
  end;
  return true;
end;

function is_trk_word(w: word_t): boolean;
begin
  if trk_set then
    return w = trk_word;
  end;
  return false;
end;

-- remap lookup, the lowest valid entry serves
function hit(w: word_t): spare_idx_t;
begin
  for s: spare_t do
    if sp[s].st = SP_INSTALLED & sp[s].word = w then
      return s;
    end;
  end;
  return SPARES;
end;

-- the tracked write, or a later one, as a read of the tracked word sees it
function served_has(): boolean;
var s: spare_idx_t;
begin
  if !trk_set then
    return false;
  end;
  s := hit(trk_word);
  if s = SPARES then
    return mem_has;
  end;
  return sp[s].has;
end;

-- a write of a remapped word writes the spare and the macro row
procedure write_word(w: word_t; has: boolean);
var s: spare_idx_t;
begin
  if is_trk_word(w) then
    mem_has := has;
    s := hit(w);
    if s != SPARES then
      sp[s].has := has;
    end;
  end;
end;

function repair_in_flight(): boolean;
begin
  for i: haz_t do
    if haz[i].valid & haz[i].src = SRC_REPAIR then
      return true;
    end;
  end;
  return retiring.valid;
end;

-- a held or checked request is work for its bank like a pending one
function repair_work(): boolean;
begin
  return pend[0].valid | repair_in_flight() | (HELD_IS_WORK & rq.valid);
end;

function repair_waits(): boolean;
begin
  return DENY_REPAIR & repair_work();
end;

function queued_repair(w: word_t): boolean;
begin
  for p: pend_idx_t do
    if pend[p].valid & pend[p].word = w then
      return true;
    end;
  end;
  for i: haz_t do
    if haz[i].valid & haz[i].src = SRC_REPAIR & haz[i].word = w then
      return true;
    end;
  end;
  if retiring.valid then
    return retiring.word = w;
  end;
  return false;
end;

-- without reservation only installed spares count
function spare_left(): boolean;
begin
  for s: spare_t do
    if sp[s].st = SP_FREE | (!RESERVE_AT_ACCEPT & sp[s].st != SP_INSTALLED) then
      return true;
    end;
  end;
  return false;
end;

function free_spare(): spare_t;
begin
  for s: spare_t do
    if sp[s].st != SP_INSTALLED & (sp[s].st = SP_FREE | !RESERVE_AT_ACCEPT) then
      return s;
    end;
  end;
  -- the unreserved variant finds none and overwrites spare 0
  return 0;
end;

function auto_pending(): boolean;
begin
  for p: pend_idx_t do
    if pend[p].valid & !pend[p].cmd then
      return true;
    end;
  end;
  return false;
end;

-- traffic may be granted and taken by the intake (running, or running and
-- denying)
function running(): boolean;
begin
  return ps = PS_RUN;
end;

-- the macro is clocked
function clocked(): boolean;
begin
  return ps != PS_STOPPED & ps != PS_RETAINED;
end;

function lanes_busy(): boolean;
begin
  if rd.st = R_LANE | scr.st = S_LANE then
    return true;
  end;
  for i: haz_t do
    if haz[i].valid & haz[i].phase = H_LANE then
      return true;
    end;
  end;
  return false;
end;

-- a port request from its issue, queued or in a window, a table entry or a
-- pending repair is for the bank; the patrol does not count
function qactive(): boolean;
begin
  for p: port_t do
    if wr[p].st != W_IDLE then
      return true;
    end;
  end;
  return rd.st = R_BANKQ | !table_empty() | repair_waits();
end;

-- a stored fault waits for the intake; the design counts it with QACTIVE
function fault_waits(): boolean;
begin
  return DENY_STORED_FAULT & inj.st = I_INTAKE;
end;

function partial_pending(): boolean;
begin
  for p: port_t do
    if wr[p].st = W_INTAKE | wr[p].st = W_RMW then
      return true;
    end;
  end;
  return false;
end;

function idle(): boolean;
begin
  for p: port_t do
    if wr[p].st != W_IDLE then
      return false;
    end;
  end;
  return rd.st = R_IDLE & scr.st = S_IDLE & !wbq.valid & inj.st = I_IDLE
         & table_empty() & !rq.valid & !repair_work();
end;

procedure clear_hent(i: haz_t);
begin
  undefine haz[i];
  haz[i].valid := false;
end;

-- a request is checked against the record, the pending set and the repair
-- in flight; an accepted one reserves a spare and is pending
function accepts(w: word_t): boolean;
begin
  return hit(w) = SPARES & !(RESERVE_AT_ACCEPT & queued_repair(w))
         & spare_left() & !pend[PEND_N-1].valid;
end;

procedure check(w: word_t; cmd: boolean);
var p: pend_idx_t; s: spare_t; found: boolean;
begin
  if accepts(w) then
    found := false;
    for i: pend_idx_t do
      if !pend[i].valid & !found then
        p := i;
        found := true;
      end;
    end;
    pend[p].valid := true;
    pend[p].word := w;
    pend[p].cmd := cmd;
    if RESERVE_AT_ACCEPT then
      s := free_spare();
      sp[s].st := SP_RESERVED;
      sp[s].word := w;
      sp[s].has := false;
      pend[p].spare := s;
    end;
  end;
end;

procedure pop_pend();
begin
  for p: pend_idx_t do
    if p < PEND_N-1 then
      pend[p] := pend[p+1];
    end;
  end;
  undefine pend[PEND_N-1];
  pend[PEND_N-1].valid := false;
end;

-- the install writes the copy into the spare and the macro row, and its
-- remap entry becomes valid in the same write
procedure install(i: haz_t);
var w: word_t; s: spare_t;
begin
  w := haz[i].word;
  s := haz[i].spare;
  if is_trk_word(w) then
    assert !(served_has() & !haz[i].snap) "install loses the tracked write";
  end;
  assert !(sp[s].st = SP_INSTALLED & sp[s].word != w)
    "spare given to two words";
  sp[s].word := w;
  sp[s].has := is_trk_word(w) & haz[i].snap;
  if is_trk_word(w) then
    mem_has := haz[i].snap;
  end;
  if INSTALL_AT_WRITE then
    sp[s].st := SP_INSTALLED;
  else
    retiring.valid := true;
    retiring.word := w;
    retiring.spare := s;
  end;
end;

procedure rmw_write(i: haz_t);
var w: word_t;
begin
  w := haz[i].word;
  if haz[i].src = SRC_PORT0 then
    if wr[0].trk then
      assert !trk_done "tracked write performed twice";
      trk_done := true;
      trk_b := true;
      write_word(w, true);
    elsif is_trk_word(w) then
      assert !(served_has() & !haz[i].snap) "merge loses the tracked write";
      write_word(w, haz[i].snap);
    end;
    wr[0].st := W_IDLE;
    wr[0].trk := false;
  elsif haz[i].src = SRC_REPAIR then
    install(i);
  else
    if is_trk_word(w) then
      assert !(served_has() & !haz[i].snap) "write-back loses the tracked write";
      write_word(w, haz[i].snap);
    end;
    if haz[i].src = SRC_INJECT then
      undefine inj;
      inj.st := I_IDLE;
    end;
  end;
  clear_hent(i);
end;

-- port write streams, one burst of one word outstanding

ruleset p: port_t; w: word_t; partial: boolean; pick: boolean do
rule "port write request"
  wr[p].st = W_IDLE & (!pick | !trk_set) & !quiet
==>
begin
  wr[p].word := w;
  wr[p].trk := pick;
  wr[p].st := partial ? W_INTAKE : W_BANKQ;
  if pick then
    trk_set := true;
    trk_word := w;
    trk_done := false;
    trk_b := false;
    mem_has := false;
    for s: spare_t do
      sp[s].has := false;
    end;
  end;
end;
end;

ruleset p: port_t do
rule "bank grants a full write"
  wr[p].st = W_BANKQ & running() & !locked(wr[p].word)
==>
begin
  if wr[p].trk then
    assert !trk_done "tracked write performed twice";
    trk_done := true;
    trk_b := true;
    write_word(wr[p].word, true);
  end;
  wr[p].st := W_IDLE;
  wr[p].trk := false;
end;
end;

-- port 1 read stream

ruleset w: word_t do
rule "port read request"
  rd.st = R_IDLE & !quiet
==>
begin
  rd.st := R_BANKQ;
  rd.word := w;
  rd.must_see := trk_b & is_trk_word(w);
end;
end;

rule "bank grants a read"
  rd.st = R_BANKQ & running() & !locked(rd.word)
==>
begin
  if rd.must_see then
    assert served_has() "read after B misses the write";
  end;
  rd.st := R_LANE;
end;

-- a hard fault of the read makes an automatic repair request
ruleset hard: boolean do
rule "read data leaves the lane"
  rd.st = R_LANE
  & (!hard | (REPAIR & HARD_FAULTS & !rq.valid & accepts(rd.word)))
==>
begin
  if hard then
    rq.valid := true;
    rq.word := rd.word;
  end;
  undefine rd;
  rd.st := R_IDLE;
end;
end;

-- scrubber patrol, skipping a bank that is not running

ruleset w: word_t do
rule "patrol read request"
  scr.st = S_IDLE & !wbq.valid & running() & !quiet
==>
begin
  scr.st := S_BANKQ;
  scr.word := w;
end;
end;

rule "bank grants a patrol read"
  scr.st = S_BANKQ & running() & !locked(scr.word)
==>
begin
  scr.st := S_LANE;
end;

rule "patrol skips a bank that does not serve"
  scr.st = S_BANKQ & !running()
==>
begin
  undefine scr;
  scr.st := S_IDLE;
end;

ruleset err: boolean do
rule "patrol result"
  scr.st = S_LANE
==>
begin
  if err then
    assert clocked() "write-back queued for a stopped bank";
    wbq.valid := true;
    wbq.word := scr.word;
  end;
  undefine scr;
  scr.st := S_IDLE;
end;
end;

-- stored injection

ruleset w: word_t do
-- fired by a port access that the bank accepts, so only while it runs
rule "stored injection request"
  INJECT & inj.st = I_IDLE & !quiet & running()
==>
begin
  inj.st := I_INTAKE;
  inj.word := w;
end;
end;

-- rmw intake, one source at a time

ruleset k: haz_t; s: src_t do
rule "rmw intake"
  !haz[k].valid & (running() | (!INTAKE_RUNNING_ONLY & clocked()))
  & (   (s = SRC_PORT0 & wr[0].st = W_INTAKE & !locked(wr[0].word))
      | (s = SRC_SCRUB & wbq.valid & !locked(wbq.word))
      | (s = SRC_INJECT & inj.st = I_INTAKE & !locked(inj.word))
      | (s = SRC_REPAIR & pend[0].valid & !repair_in_flight()
         & !locked(pend[0].word)))
  & (k = 0 | haz[0].valid)
==>
begin
  haz[k].valid := true;
  haz[k].src := s;
  haz[k].phase := H_READQ;
  undefine haz[k].snap;
  switch s
    case SRC_PORT0:
      haz[k].word := wr[0].word;
      wr[0].st := W_RMW;
    case SRC_SCRUB:
      haz[k].word := wbq.word;
      undefine wbq;
      wbq.valid := false;
    case SRC_INJECT:
      haz[k].word := inj.word;
      inj.st := I_RMW;
    case SRC_REPAIR:
      haz[k].word := pend[0].word;
      if RESERVE_AT_ACCEPT then
        haz[k].spare := pend[0].spare;
      else
        haz[k].spare := free_spare();
        if sp[haz[k].spare].st = SP_FREE then
          sp[haz[k].spare].st := SP_RESERVED;
        end;
      end;
      pop_pend();
  end;
end;
end;

ruleset k: haz_t do
rule "bank grants an rmw read"
  haz[k].valid & haz[k].phase = H_READQ
  & (running() | (!INTAKE_RUNNING_ONLY & clocked()))
==>
begin
  haz[k].snap := is_trk_word(haz[k].word) & served_has();
  haz[k].phase := H_LANE;
end;
end;

ruleset k: haz_t; clean: boolean do
rule "rmw lane result"
  haz[k].valid & haz[k].phase = H_LANE & (!clean | haz[k].src = SRC_SCRUB)
==>
begin
  if clean then
    clear_hent(k);
  else
    haz[k].phase := H_WRITEQ;
  end;
end;
end;

ruleset k: haz_t do
rule "bank grants an rmw write"
  haz[k].valid & haz[k].phase = H_WRITEQ
  & (running() | (!INTAKE_RUNNING_ONLY & clocked()))
==>
begin
  rmw_write(k);
end;
end;

-- repair commands, in any bank state, and the check of automatic requests

ruleset w: word_t do
rule "repair command"
  REPAIR & !quiet & accepts(w)
==>
begin
  check(w, true);
end;
end;

rule "repair request checked"
  rq.valid
==>
begin
  check(rq.word, false);
  undefine rq;
  rq.valid := false;
end;

-- only with the entry made valid after the release
rule "repair retires"
  retiring.valid
==>
begin
  sp[retiring.spare].st := SP_INSTALLED;
  undefine retiring;
  retiring.valid := false;
end;

-- q-channel of the power controller; it may raise qreqn before a response
-- (withdrawal) and lowers it only from the run handshake state

rule "qreqn falls"
  qreqn_pin & qacceptn & !qdeny & !quiet
==>
begin
  qreqn_pin := false;
end;

rule "qreqn rises"
  !qreqn_pin
==>
begin
  qreqn_pin := true;
end;

rule "qreqn synchroniser"
  qreqn != qreqn_pin
==>
begin
  qreqn := qreqn_pin;
end;

-- bank power control on the synchronized qreqn

rule "request in a pass is denied at once"
  ps = PS_PASS & !qreqn & !qdeny
==>
begin
  if DENY_UNFINISHED_PASS then
    qdeny := true;
  else
    ps := PS_DRAIN;
  end;
end;

rule "bank stops granting"
  ps = PS_RUN & !qreqn & !qdeny
==>
begin
  ps := PS_DRAIN;
end;

rule "request withdrawn in the drain"
  ps = PS_DRAIN & qreqn & WITHDRAW_IN_DRAIN
==>
begin
  ps := PS_RUN;
end;

-- the fixed drain time covers every lane, so the decision follows the last
-- access of the bank out of its lane and its hard fault into its holder
rule "drain ends"
  ps = PS_DRAIN & (!lanes_busy() | !DRAIN_WAITS_LANES)
  & (!qreqn | !WITHDRAW_IN_DRAIN)
==>
begin
  assert !qreqn "response to a withdrawn request";
  if !table_empty() | wbq.valid | (DENY_QACTIVE & qactive()) | fault_waits()
     | repair_waits() | (DENY_UNFINISHED_PASS & pass_active) then
    ps := pass_active ? PS_PASS : PS_RUN;
    qdeny := true;
  else
    assert !partial_pending() "partial write pending when qacceptn falls";
    assert !repair_work() "repair pending or in flight when qacceptn falls";
    ps := PS_RETAINED;
    qacceptn := false;
  end;
end;

rule "deny ends"
  (ps = PS_RUN | ps = PS_PASS) & qdeny & qreqn
==>
begin
  qdeny := false;
end;

-- a fill after reset, an exit pass or a fill after retention; the model
-- treats both passes alike
rule "bank leaves stopped or retained"
  (ps = PS_STOPPED | ps = PS_RETAINED) & qreqn
==>
begin
  assert table_empty() & !wbq.valid & !lanes_busy()
    "stopped bank holds work";
  qacceptn := true;
  ps := PS_PASS;
  pass_active := true;
  pass_idx := 0;
end;

-- exit pass: exclusive, writes back directly; a fill or a scrub of a
-- word leaves the tracked write readable in the model's sense
rule "pass step"
  pass_active & clocked()
==>
begin
  assert table_empty() "exit pass meets a locked word";
  assert !wbq.valid "exit pass meets a queued write-back";
  if pass_idx = NWORD - 1 then
    pass_active := false;
    undefine pass_idx;
    if ps = PS_PASS then
      ps := PS_RUN;
    end;
  else
    pass_idx := pass_idx + 1;
  end;
end;

rule "traffic stops"
  !quiet
==>
begin
  quiet := true;
end;

-- with traffic stopped every state must reach this one
rule "drained"
  quiet & idle() & ps = PS_RUN & !qdeny & !pass_active
==>
begin
end;

ruleset pin: boolean do
startstate "reset"
begin
  for p: port_t do
    undefine wr[p];
    wr[p].st := W_IDLE;
    wr[p].trk := false;
  end;
  undefine rd;
  rd.st := R_IDLE;
  undefine scr;
  scr.st := S_IDLE;
  undefine wbq;
  wbq.valid := false;
  undefine inj;
  inj.st := I_IDLE;
  for i: haz_t do
    undefine haz[i];
    haz[i].valid := false;
  end;
  for s: spare_t do
    undefine sp[s];
    sp[s].st := SP_FREE;
    sp[s].has := false;
  end;
  undefine rq;
  rq.valid := false;
  for p: pend_idx_t do
    undefine pend[p];
    pend[p].valid := false;
  end;
  undefine retiring;
  retiring.valid := false;
  ps := PS_STOPPED;
  qreqn_pin := pin;
  qreqn := false;
  qacceptn := false;
  qdeny := false;
  pass_active := false;
  undefine pass_idx;
  trk_set := false;
  undefine trk_word;
  trk_done := false;
  trk_b := false;
  mem_has := false;
  quiet := false;
end;
end;

invariant "one lock per word"
  forall i: haz_t do forall j: haz_t do
    (i != j & holds_lock(i) & holds_lock(j)) -> haz[i].word != haz[j].word
  end end;

invariant "word valid in one remap entry at most"
  forall i: spare_t do forall j: spare_t do
    (i != j & sp[i].st = SP_INSTALLED & sp[j].st = SP_INSTALLED)
    -> sp[i].word != sp[j].word
  end end;

invariant "stopped bank has no automatic repair held, pending or in flight"
  !clocked() -> (!rq.valid & !auto_pending() & !repair_in_flight());

invariant "table holds only a running or draining bank"
  !table_empty() -> ((ps = PS_RUN | ps = PS_DRAIN) & !pass_active);

invariant "stopped bank has no queued write-back and empty lanes"
  !clocked() -> (!wbq.valid & !lanes_busy());

invariant "stopped bank has no waiting stored fault"
  !clocked() -> inj.st != I_INTAKE;

invariant "stopped bank has finished its fill or exit pass"
  !clocked() -> !pass_active;

invariant "q-channel outputs"
  !(qdeny & !qacceptn) & (qacceptn = clocked());

invariant "tracked write visible once drained"
  (idle() & trk_set) -> (trk_done & served_has());
