-- cycle model of bank allocation, hazard table, read-modify-write and the
-- install of a spare row; one bank, two words, one spare; requesters are the
-- port 0 write stream, the port 1 read stream, the rmw engine and the
-- scrubber (patrol reads)

const
  WIN: 2;
  RWIN: 1;
  HAZ: 2;
  STARVE_BOUND: 1;
  ANTI_STARVE: true;
  INJECT: false;
  PATROL: true;
  PARTIAL_WAITS: true;
  HANDOFF_HOLDS: true;
  REPAIR: false;
  REPAIR_LOCKS: true;
  INSTALL_AT_WRITE: true;
  STALL_MAX: 3;

  REQ_W0: 0;
  REQ_R1: 1;
  REQ_RMW: 2;
  REQ_SCRUB: 3;
  REQ_NONE: 4;

type
  word_t: 0..1;
  win_t: 0..WIN-1;
  rwin_idx_t: 0..RWIN-1;
  haz_t: 0..HAZ-1;
  req_t: 0..3;
  pick_t: 0..4;
  count_t: 0..STARVE_BOUND+1;
  stall_t: 0..STALL_MAX+1;

  -- ghost order of a port 0 write against the tracked write to its word
  rel_t: enum { REL_NONE, REL_OLDER, REL_TRACKED, REL_YOUNGER };
  op_t: enum { OP_READ, OP_WRITE };
  src_t: enum { SRC_PARTIAL, SRC_SCRUB, SRC_INJECT, SRC_REPAIR };
  phase_t: enum { PH_READ, PH_READING, PH_LANE, PH_WRITE };
  win_in_t: enum { WIN_NONE, WIN_FULL0, WIN_FULL1, WIN_PART0, WIN_PART1 };
  bg_in_t: enum { BG_NONE, BG_PATROL0, BG_PATROL1, BG_INJECT0, BG_INJECT1,
                  BG_REPAIR0, BG_REPAIR1 };
  -- installed: the remap entry is valid
  spst_t: enum { SP_FREE, SP_RESERVED, SP_INSTALLED };

  -- at most one new request enters per cycle
  in_t: enum { IN_NONE, IN_FULL0, IN_FULL1, IN_PART0, IN_PART1,
               IN_FULL0_T, IN_FULL1_T, IN_PART0_T, IN_PART1_T,
               IN_READ0, IN_READ1, IN_PATROL0, IN_PATROL1,
               IN_INJECT0, IN_INJECT1, IN_REPAIR0, IN_REPAIR1 };

  wentry_t: record
    valid: boolean;
    word: word_t;
    partial: boolean;
    elig: boolean;
    grant: boolean;
    handed: boolean;
    rel: rel_t;
  end;

  rentry_t: record
    valid: boolean;
    word: word_t;
    elig: boolean;
    grant: boolean;
    must_see: boolean;
  end;

  hentry_t: record
    valid: boolean;
    word: word_t;
    src: src_t;
    phase: phase_t;
    grant: boolean;
    fresh: boolean;
    snap: boolean;
    rel: rel_t;
  end;

  access_t: record
    valid: boolean;
    req: req_t;
    op: op_t;
    word: word_t;
    slot: haz_t;
    src: src_t;
    snap: boolean;
    rel: rel_t;
    must_see: boolean;
  end;

  scrub_t: record
    valid: boolean;
    word: word_t;
    elig: boolean;
    grant: boolean;
  end;

  pend_t: record
    valid: boolean;
    word: word_t;
  end;

  table_t: array[haz_t] of hentry_t;
  wwin_t: array[win_t] of wentry_t;
  rwin_t: array[rwin_idx_t] of rentry_t;

var
  wwin: wwin_t;
  rwin: rwin_t;
  haz: table_t;
  haz_old: haz_t;
  scr: scrub_t;
  wbq: pend_t;
  injq: pend_t;

  -- pending repair, the spare and its remap entry; sp_has is the ghost data
  repq: pend_t;
  spst: spst_t;
  sp_word: word_t;
  sp_has: boolean;

  bir: access_t;
  wrr: req_t;
  rec: array[word_t] of array[req_t] of boolean;
  starve: count_t;
  stall: stall_t;

  -- ghost tracked write
  trk_set: boolean;
  trk_word: word_t;
  trk_done: boolean;
  trk_b: boolean;
  mem_has: boolean;

-- helpers on the table as it stands at the start of the cycle

function holds_lock(e: hentry_t): boolean;
begin
  return e.valid & (e.src != SRC_REPAIR | REPAIR_LOCKS);
end;

function locked(h: table_t; w: word_t): boolean;
begin
  for i: haz_t do
    if holds_lock(h[i]) & h[i].word = w then
      return true;
    end;
  end;
  return false;
end;

function table_full(h: table_t): boolean;
begin
  for i: haz_t do
    if !h[i].valid then
      return false;
    end;
  end;
  return true;
end;

function recorded(w: word_t): boolean;
begin
  for r: req_t do
    if rec[w][r] then
      return true;
    end;
  end;
  return false;
end;

-- window slot that may go to the intake, only the oldest with PARTIAL_WAITS;
-- the offer in the cycle after a hand-off is ignored
function partial_slot(): pick_t;
begin
  for i: win_t do
    if wwin[i].valid & wwin[i].handed then
      return WIN;
    end;
  end;
  for i: win_t do
    if wwin[i].valid & wwin[i].partial & (i = 0 | !PARTIAL_WAITS) then
      return i;
    end;
  end;
  return WIN;
end;

function intake_ready(s: src_t): boolean;
var w: word_t;
begin
  if table_full(haz) then
    return false;
  end;
  if s = SRC_PARTIAL then
    if partial_slot() = WIN then
      return false;
    end;
    w := wwin[partial_slot()].word;
  elsif s = SRC_SCRUB then
    if !wbq.valid then
      return false;
    end;
    w := wbq.word;
  elsif s = SRC_INJECT then
    if !injq.valid then
      return false;
    end;
    w := injq.word;
  else
    if !repq.valid then
      return false;
    end;
    w := repq.word;
  end;
  return !locked(haz, w) & !recorded(w);
end;

function any_intake_ready(): boolean;
begin
  return intake_ready(SRC_PARTIAL) | intake_ready(SRC_SCRUB)
         | intake_ready(SRC_INJECT) | intake_ready(SRC_REPAIR);
end;

function input_ok(i: in_t): boolean;
begin
  switch i
    case IN_NONE:
      return true;
    case IN_FULL0, IN_FULL1, IN_PART0, IN_PART1:
      return !wwin[WIN-1].valid;
    case IN_FULL0_T, IN_FULL1_T, IN_PART0_T, IN_PART1_T:
      return !wwin[WIN-1].valid & !trk_set;
    case IN_READ0, IN_READ1:
      return !rwin[RWIN-1].valid;
    case IN_PATROL0, IN_PATROL1:
      return PATROL & !scr.valid & !wbq.valid & !(bir.valid & bir.req = REQ_SCRUB);
    case IN_INJECT0, IN_INJECT1:
      return INJECT & !injq.valid;
  else
    return REPAIR & spst = SP_FREE;
  end;
end;

function lane_scrub(): boolean;
begin
  for i: haz_t do
    if haz[i].valid & haz[i].phase = PH_LANE & haz[i].src = SRC_SCRUB then
      return true;
    end;
  end;
  return false;
end;

function idle(): boolean;
begin
  for i: win_t do
    if wwin[i].valid then
      return false;
    end;
  end;
  for i: rwin_idx_t do
    if rwin[i].valid then
      return false;
    end;
  end;
  for i: haz_t do
    if haz[i].valid then
      return false;
    end;
  end;
  return !scr.valid & !wbq.valid & !injq.valid & !repq.valid & !bir.valid;
end;

-- remap lookup of the bank's input register
function hit(w: word_t): boolean;
begin
  if spst = SP_INSTALLED then
    return sp_word = w;
  end;
  return false;
end;

-- the tracked write, or a later one, as a read of the tracked word sees it
function served_has(): boolean;
begin
  if !trk_set then
    return false;
  end;
  if hit(trk_word) then
    return sp_has;
  end;
  return mem_has;
end;

-- a write of a remapped word writes the spare and the macro row
procedure write_word(w: word_t; has: boolean);
begin
  if trk_set then
    if trk_word = w then
      mem_has := has;
      if hit(w) then
        sp_has := has;
      end;
    end;
  end;
end;

procedure clear_went(var e: wentry_t);
begin
  undefine e;
  e.valid := false;
end;

procedure clear_rent(var e: rentry_t);
begin
  undefine e;
  e.valid := false;
end;

procedure clear_hent(var e: hentry_t);
begin
  undefine e;
  e.valid := false;
end;

procedure pop_wwin();
begin
  for i: win_t do
    if i < WIN-1 then
      wwin[i] := wwin[i+1];
    end;
  end;
  clear_went(wwin[WIN-1]);
end;

procedure drop_wwin(k: win_t);
begin
  for i: win_t do
    if i >= k & i < WIN-1 then
      wwin[i] := wwin[i+1];
    end;
  end;
  clear_went(wwin[WIN-1]);
end;

procedure pop_rwin();
begin
  for i: rwin_idx_t do
    if i < RWIN-1 then
      rwin[i] := rwin[i+1];
    end;
  end;
  clear_rent(rwin[RWIN-1]);
end;

-- bank execution of the access accepted in the previous cycle

procedure perform(a: access_t; patrol_error: boolean);
var tw: boolean;
begin
  tw := false;
  if trk_set then
    tw := a.word = trk_word;
  end;
  if a.req = REQ_W0 then
    switch a.rel
      case REL_TRACKED:
        assert !trk_done "tracked write performed twice";
        trk_done := true;
        write_word(a.word, true);
      case REL_OLDER:
        assert !trk_done "older write of the stream lands on a younger one";
      case REL_YOUNGER:
        assert trk_done "younger write of the stream lands first";
    else
    end;
  elsif a.req = REQ_R1 then
    if a.must_see then
      assert served_has() "read after B misses the write";
    end;
  elsif a.req = REQ_SCRUB then
    if patrol_error then
      assert !wbq.valid "write-back queue overrun";
      wbq.valid := true;
      wbq.word := a.word;
    end;
  elsif a.op = OP_READ then
    haz[a.slot].snap := tw & served_has();
    haz[a.slot].phase := PH_LANE;
  elsif a.src = SRC_REPAIR then
    -- the install writes the copy into the spare and the macro row, and
    -- the remap entry becomes valid in the same cycle
    if tw then
      assert !(served_has() & !a.snap) "install loses the tracked write";
      mem_has := a.snap;
    end;
    sp_has := tw & a.snap;
    if INSTALL_AT_WRITE then
      spst := SP_INSTALLED;
    end;
  else
    switch a.rel
      case REL_TRACKED:
        assert !trk_done "tracked write performed twice";
        trk_done := true;
        write_word(a.word, true);
      case REL_OLDER:
        assert !trk_done "older write of the stream lands on a younger one";
      case REL_YOUNGER:
        assert trk_done "younger write of the stream lands first";
        assert a.snap "merge base misses the tracked write";
    else
      if tw then
        assert !(served_has() & !a.snap) "write-back loses the tracked write";
        write_word(a.word, a.snap);
      end;
    end;
  end;
end;

ruleset inp: in_t; pick: src_t; rmw_clean: boolean; patrol_error: boolean do
rule "cycle"
  input_ok(inp)
  & (!rmw_clean | lane_scrub())
  & (!patrol_error | (bir.valid & bir.req = REQ_SCRUB))
  & (intake_ready(pick) | (!any_intake_ready() & pick = SRC_PARTIAL))
==>
var
  w_in: win_in_t;
  trk_pick: boolean;
  r_in: 0..2;
  bg_in: bg_in_t;
  ow: wwin_t;
  orr: rwin_t;
  oh: table_t;
  os: scrub_t;
  ob: access_t;
  owbq: pend_t;
  oinj: pend_t;
  orep: pend_t;
  otrk_b: boolean;
  owrr: req_t;
  do_alloc: boolean;
  pslot: pick_t;
  freed: array[haz_t] of boolean;
  freed_any: boolean;
  acc: pick_t;
  acc_slot: haz_t;
  acc_word: word_t;
  requesting: array[req_t] of boolean;
  gnt: pick_t;
  r: req_t;
  gslot: haz_t;
  gfound: boolean;
  alloc_word: word_t;
  k: haz_t;
  nw: word_t;
  nslot: win_t;
  rslot: rwin_idx_t;
  found: boolean;
  lane_any: boolean;
begin
  w_in := WIN_NONE;
  trk_pick := false;
  r_in := 0;
  bg_in := BG_NONE;
  switch inp
    case IN_FULL0: w_in := WIN_FULL0;
    case IN_FULL1: w_in := WIN_FULL1;
    case IN_PART0: w_in := WIN_PART0;
    case IN_PART1: w_in := WIN_PART1;
    case IN_FULL0_T: w_in := WIN_FULL0; trk_pick := true;
    case IN_FULL1_T: w_in := WIN_FULL1; trk_pick := true;
    case IN_PART0_T: w_in := WIN_PART0; trk_pick := true;
    case IN_PART1_T: w_in := WIN_PART1; trk_pick := true;
    case IN_READ0: r_in := 1;
    case IN_READ1: r_in := 2;
    case IN_PATROL0: bg_in := BG_PATROL0;
    case IN_PATROL1: bg_in := BG_PATROL1;
    case IN_INJECT0: bg_in := BG_INJECT0;
    case IN_INJECT1: bg_in := BG_INJECT1;
    case IN_REPAIR0: bg_in := BG_REPAIR0;
    case IN_REPAIR1: bg_in := BG_REPAIR1;
  else
  end;
  ow := wwin;
  orr := rwin;
  oh := haz;
  os := scr;
  ob := bir;
  owbq := wbq;
  oinj := injq;
  orep := repq;
  otrk_b := trk_b;
  owrr := wrr;
  do_alloc := any_intake_ready();
  pslot := partial_slot();
  for i: haz_t do
    freed[i] := false;
  end;
  freed_any := false;

  -- perform last cycle's access
  undefine bir;
  bir.valid := false;
  if ob.valid then
    perform(ob, patrol_error);
  end;

  -- rmw lane result
  lane_any := false;
  for i: haz_t do
    if oh[i].valid & oh[i].phase = PH_LANE then
      lane_any := true;
      if oh[i].src = SRC_SCRUB & rmw_clean then
        freed[i] := true;
      else
        haz[i].phase := PH_WRITE;
      end;
    end;
  end;

  -- accept the registered grant
  acc := REQ_NONE;
  if ow[0].valid & ow[0].grant then
    acc := REQ_W0;
  end;
  if orr[0].valid & orr[0].grant then
    assert acc = REQ_NONE "two grants on one bank";
    acc := REQ_R1;
  end;
  if os.valid & os.grant then
    assert acc = REQ_NONE "two grants on one bank";
    acc := REQ_SCRUB;
  end;
  for i: haz_t do
    if oh[i].valid & oh[i].grant then
      assert acc = REQ_NONE "two grants on one bank";
      acc := REQ_RMW;
      acc_slot := i;
    end;
  end;
  for i: win_t do
    if i > 0 then
      assert !(ow[i].valid & ow[i].grant) "grant beyond the oldest entry";
    end;
  end;
  for i: rwin_idx_t do
    if i > 0 then
      assert !(orr[i].valid & orr[i].grant) "grant beyond the oldest entry";
    end;
  end;

  if acc != REQ_NONE then
    bir.valid := true;
    bir.req := acc;
    if acc = REQ_W0 then
      acc_word := ow[0].word;
      bir.op := OP_WRITE;
      bir.word := acc_word;
      bir.rel := ow[0].rel;
      if ow[0].rel = REL_TRACKED then
        trk_b := true;
      end;
      pop_wwin();
    elsif acc = REQ_R1 then
      acc_word := orr[0].word;
      bir.op := OP_READ;
      bir.word := acc_word;
      bir.must_see := orr[0].must_see;
      starve := 0;
      pop_rwin();
    elsif acc = REQ_SCRUB then
      acc_word := os.word;
      bir.op := OP_READ;
      bir.word := acc_word;
      undefine scr;
      scr.valid := false;
    else
      acc_word := oh[acc_slot].word;
      bir.word := acc_word;
      bir.slot := acc_slot;
      haz[acc_slot].grant := false;
      if oh[acc_slot].phase = PH_READ then
        bir.op := OP_READ;
        haz[acc_slot].phase := PH_READING;
      else
        assert oh[acc_slot].phase = PH_WRITE "rmw grant in a waiting phase";
        bir.op := OP_WRITE;
        bir.src := oh[acc_slot].src;
        bir.snap := oh[acc_slot].snap;
        bir.rel := oh[acc_slot].rel;
        if oh[acc_slot].rel = REL_TRACKED then
          trk_b := true;
        end;
        freed[acc_slot] := true;
      end;
    end;

    -- a foreign access to a locked word goes ahead of the engine's read
    if acc != REQ_RMW then
      for i: haz_t do
        if holds_lock(oh[i]) & oh[i].word = acc_word then
          assert oh[i].phase = PH_READ & !oh[i].grant
            "foreign access accepted after the engine's read";
        end;
      end;
    end;

    for w: word_t do
      rec[w][acc] := false;
    end;
    wrr := (acc + 1) % 4;
  end;

  -- requests; entries holding a registered grant stay out
  requesting[REQ_W0] := ow[0].valid & ow[0].elig & !ow[0].grant;
  requesting[REQ_R1] := orr[0].valid & orr[0].elig & !orr[0].grant;
  requesting[REQ_SCRUB] := os.valid & os.elig & !os.grant;

  -- rmw presents one request, oldest write first, then oldest read
  gfound := false;
  for i: haz_t do
    if oh[i].valid & oh[i].phase = PH_WRITE & !oh[i].grant then
      if !gfound | i = haz_old then
        gslot := i;
      end;
      gfound := true;
    end;
  end;
  if !gfound then
    for i: haz_t do
      if oh[i].valid & oh[i].phase = PH_READ & !oh[i].grant then
        if !gfound | i = haz_old then
          gslot := i;
        end;
        gfound := true;
      end;
    end;
  end;
  requesting[REQ_RMW] := gfound;

  -- round-robin grant from the pointer of the cycle start
  gnt := REQ_NONE;
  for j: req_t do
    r := (owrr + j) % 4;
    if gnt = REQ_NONE & requesting[r] then
      gnt := r;
    end;
  end;

  -- rmw intake
  if do_alloc then
    found := false;
    for i: haz_t do
      if !oh[i].valid & !found then
        k := i;
        found := true;
      end;
    end;
    haz[k].valid := true;
    haz[k].src := pick;
    haz[k].phase := PH_READ;
    haz[k].grant := false;
    haz[k].fresh := true;
    undefine haz[k].snap;
    haz[k].rel := REL_NONE;
    if pick = SRC_PARTIAL then
      assert pslot != WIN "intake without a partial write";
      alloc_word := ow[pslot].word;
      haz[k].rel := ow[pslot].rel;
      assert !ow[pslot].grant "partial write holds a grant";
      assert !(pslot = 0 & acc = REQ_W0) "partial write accepted at the bank";
      if acc = REQ_W0 then
        nslot := pslot - 1;
      else
        nslot := pslot;
      end;
      if HANDOFF_HOLDS then
        wwin[nslot].handed := true;
      else
        drop_wwin(nslot);
      end;
    elsif pick = SRC_SCRUB then
      alloc_word := owbq.word;
      assert !(ob.valid & ob.req = REQ_SCRUB & patrol_error)
        "write-back queue written and read in one cycle";
      undefine wbq;
      wbq.valid := false;
    elsif pick = SRC_INJECT then
      alloc_word := oinj.word;
      undefine injq;
      injq.valid := false;
    else
      alloc_word := orep.word;
      undefine repq;
      repq.valid := false;
      if !INSTALL_AT_WRITE then
        spst := SP_INSTALLED;
      end;
    end;
    haz[k].word := alloc_word;
    for i: haz_t do
      if i != k & oh[i].valid then
        haz_old := i;
      end;
    end;
  end;

  -- the window drops a handed-off entry when the registered ready arrives
  for i: win_t do
    if ow[i].valid & ow[i].handed then
      found := false;
      for j: win_t do
        if wwin[j].valid & wwin[j].handed & !found then
          drop_wwin(j);
          found := true;
        end;
      end;
      assert found "handed-off entry lost";
    end;
  end;

  -- only the owner is granted a locked word from the second cycle after
  -- allocation
  if gnt != REQ_NONE & gnt != REQ_RMW then
    if gnt = REQ_W0 then
      nw := ow[0].word;
    elsif gnt = REQ_R1 then
      nw := orr[0].word;
    else
      nw := os.word;
    end;
    for i: haz_t do
      if holds_lock(oh[i]) & oh[i].word = nw then
        assert oh[i].fresh "foreign grant to a locked word";
      end;
    end;
  end;

  -- register the grant
  if gnt = REQ_W0 then
    wwin[0].grant := true;
  elsif gnt = REQ_R1 then
    rwin[0].grant := true;
  elsif gnt = REQ_SCRUB then
    scr.grant := true;
  elsif gnt = REQ_RMW then
    haz[gslot].grant := true;
  end;

  -- locks taken while the oldest read of port 1 waits on that word
  if do_alloc & rwin[0].valid & holds_lock(haz[k]) then
    if rwin[0].word = alloc_word & !rwin[0].grant
       & starve < STARVE_BOUND + 1 then
      starve := starve + 1;
    end;
  end;

  -- lock age
  for i: haz_t do
    if oh[i].valid then
      haz[i].fresh := false;
    end;
  end;

  -- release, and record the requesters that waited on the lock
  for i: haz_t do
    if freed[i] then
      freed_any := true;
      if ANTI_STARVE then
        if wwin[0].valid & wwin[0].word = oh[i].word & !wwin[0].partial
           & !wwin[0].grant then
          rec[oh[i].word][REQ_W0] := true;
        end;
        if rwin[0].valid & rwin[0].word = oh[i].word & !rwin[0].grant then
          rec[oh[i].word][REQ_R1] := true;
        end;
        if scr.valid & scr.word = oh[i].word & !scr.grant then
          rec[oh[i].word][REQ_SCRUB] := true;
        end;
      end;
      clear_hent(haz[i]);
    end;
  end;
  if freed_any | do_alloc then
    for i: haz_t do
      if haz[i].valid & !haz[i].fresh then
        haz_old := i;
      end;
    end;
  end;
  if !table_full(haz) then
    haz_old := 0;
  end;

  -- new requests
  if w_in != WIN_NONE then
    found := false;
    for i: win_t do
      if !wwin[i].valid & !found then
        nslot := i;
        found := true;
      end;
    end;
    nw := (w_in = WIN_FULL1 | w_in = WIN_PART1) ? 1 : 0;
    wwin[nslot].valid := true;
    wwin[nslot].word := nw;
    wwin[nslot].partial := (w_in = WIN_PART0 | w_in = WIN_PART1);
    wwin[nslot].grant := false;
    wwin[nslot].handed := false;
    wwin[nslot].rel := REL_NONE;
    if trk_pick then
      for i: win_t do
        if wwin[i].valid & i != nslot then
          if wwin[i].word = nw then
            wwin[i].rel := REL_OLDER;
          end;
        end;
      end;
      for i: haz_t do
        if haz[i].valid then
          if haz[i].src = SRC_PARTIAL & haz[i].word = nw then
            haz[i].rel := REL_OLDER;
          end;
        end;
      end;
      if bir.valid then
        if bir.op = OP_WRITE & bir.word = nw then
          if bir.req = REQ_W0 then
            bir.rel := REL_OLDER;
          elsif bir.src = SRC_PARTIAL then
            bir.rel := REL_OLDER;
          end;
        end;
      end;
      wwin[nslot].rel := REL_TRACKED;
      trk_set := true;
      trk_word := nw;
      trk_done := false;
      trk_b := false;
      mem_has := false;
      sp_has := false;
    elsif trk_set then
      if trk_word = nw then
        wwin[nslot].rel := REL_YOUNGER;
      end;
    end;
  end;
  if r_in != 0 then
    found := false;
    for i: rwin_idx_t do
      if !rwin[i].valid & !found then
        rslot := i;
        found := true;
      end;
    end;
    nw := r_in - 1;
    rwin[rslot].valid := true;
    rwin[rslot].word := nw;
    rwin[rslot].grant := false;
    rwin[rslot].must_see := false;
    if otrk_b then
      rwin[rslot].must_see := trk_word = nw;
    end;
  end;
  if bg_in = BG_PATROL0 | bg_in = BG_PATROL1 then
    scr.valid := true;
    scr.word := (bg_in = BG_PATROL1) ? 1 : 0;
    scr.grant := false;
  elsif bg_in = BG_INJECT0 | bg_in = BG_INJECT1 then
    injq.valid := true;
    injq.word := (bg_in = BG_INJECT1) ? 1 : 0;
  elsif bg_in = BG_REPAIR0 | bg_in = BG_REPAIR1 then
    repq.valid := true;
    repq.word := (bg_in = BG_REPAIR1) ? 1 : 0;
    spst := SP_RESERVED;
    sp_word := repq.word;
  end;

  -- cycles in which pending work makes no step
  if idle() | ob.valid | lane_any | acc != REQ_NONE | gnt != REQ_NONE
     | do_alloc | freed_any then
    stall := 0;
  elsif stall < STALL_MAX + 1 then
    stall := stall + 1;
  end;

  -- registered eligibility for the next cycle; the windows see the table
  -- only, the scrubber also the word allocated in this cycle
  for i: win_t do
    if wwin[i].valid then
      wwin[i].elig := i = 0 & !wwin[i].partial & !locked(oh, wwin[i].word);
    end;
  end;
  for i: rwin_idx_t do
    if rwin[i].valid then
      rwin[i].elig := i = 0 & !locked(oh, rwin[i].word);
    end;
  end;
  if scr.valid then
    scr.elig := !locked(oh, scr.word);
    if do_alloc then
      if alloc_word = scr.word then
        scr.elig := false;
      end;
    end;
  end;
end;
end;

startstate "reset"
begin
  for i: win_t do
    clear_went(wwin[i]);
  end;
  for i: rwin_idx_t do
    clear_rent(rwin[i]);
  end;
  for i: haz_t do
    clear_hent(haz[i]);
  end;
  haz_old := 0;
  undefine scr;
  scr.valid := false;
  undefine wbq;
  wbq.valid := false;
  undefine injq;
  injq.valid := false;
  undefine repq;
  repq.valid := false;
  spst := SP_FREE;
  undefine sp_word;
  sp_has := false;
  undefine bir;
  bir.valid := false;
  wrr := 0;
  for w: word_t do
    for r: req_t do
      rec[w][r] := false;
    end;
  end;
  starve := 0;
  stall := 0;
  trk_set := false;
  undefine trk_word;
  trk_done := false;
  trk_b := false;
  mem_has := false;
end;

invariant "one lock per word"
  forall i: haz_t do forall j: haz_t do
    (i != j & holds_lock(haz[i]) & holds_lock(haz[j]))
    -> haz[i].word != haz[j].word
  end end;

invariant "read under partial writes waits a bounded number of locks"
  starve <= STARVE_BOUND;

invariant "tracked write visible once drained"
  (idle() & trk_set) -> (trk_done & served_has());

invariant "pending work steps within a bounded number of cycles"
  stall <= STALL_MAX;
