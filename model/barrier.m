-- Barrier, pointer, ejection ring and commit protocol at two tiles.

const
  P: 2;            -- tiles, each with one source and one egress port
  G: 2;            -- groups per frame
  NPOS: 3;         -- group positions in the run, the second frame cut short
  NCELL: 2;        -- cells per group, also slots per round
  LAST: 1;         -- last slot of a round
  NSLOT: 2;        -- staging slots per source
  FULL: 3;         -- staging cells at which a holder of q forces
  RING: 4;         -- ejector cells, two blocks at two sources
  NENT: 2;         -- round table entries
  LAT: 1;          -- slots a cell may spend in the network after the slot it left in
  DRAIN: 2;        -- drain bound in slots, above LAT

  -- Scenario of one run: start layout, commit target and fault budgets
  S0: 2;
  E0: 2;
  CS: 1;
  CE: 2;
  BAD_TABLE: true;   -- the commit may carry a bad schedule table
  COMMITS: 1;
  HALTS: 1;
  DEATHS: 1;
  GAPS: 1;

  -- Rule switches. The shipped rules are all false.
  OLD_DONE: false;   -- done also waits for ejector room, empty at a layout change
  BUSY_PEND: false;  -- BUSY sized from the armed pending configuration alone

type
  tile_t: 0..P-1;
  pos_t: 0..NPOS;          -- NPOS is past the end of the run
  grp_t: 0..NPOS-1;
  cell_t: 0..NCELL-1;
  ncell_t: 0..NCELL;
  slot_t: 0..NSLOT-1;
  rnd_t: 0..NENT-1;
  ring_t: 0..RING;
  nsrc_t: 1..P;
  frame_t: 0..1;
  blk_t: 0..1;

  cfg_t: record
    run: boolean;
    s: nsrc_t;             -- active sources 0..s-1
    e: nsrc_t;             -- active egress ports 0..e-1
    sts: frame_t;          -- START_TS as a frame number
  end;

  mode_t: record
    act: cfg_t;
    pend: cfg_t;           -- defined while pvalid
    pvalid: boolean;
    armed: boolean;
    nackwin: boolean;      -- the next window is the nack window
    halted: boolean;
    q: pos_t;              -- release pointer
    run: boolean;          -- a round occupies this slot
    slot: 0..LAST;
    num: rnd_t;            -- last round number used
    grp: grp_t;            -- defined while run
    rs: nsrc_t;            -- round layout, defined while run
    re: nsrc_t;
  end;

  stg_slot_t: record
    valid: boolean;
    grp: grp_t;
    cv: array [cell_t] of boolean;
    rd: ncell_t;           -- reads of this group so far
    rvalid: boolean;       -- refill by position recycling
    rgrp: grp_t;
    rcnt: ncell_t;
  end;

  src_t: record
    up: boolean;
    nxt: pos_t;            -- next group the F-engine sends
    ncell: cell_t;         -- next cell of that group
    dropping: boolean;     -- rest of group nxt is dropped
    stg: array [slot_t] of stg_slot_t;
  end;

  inj_t: record
    cnt: ncell_t;          -- cells read this round
    held: boolean;         -- last-slot cell read with a hit, leaves at close
  end;

  flight_t: record
    present: boolean;
    age: 0..LAT;
    dst: tile_t;
    grp: grp_t;
  end;

  ent_t: record
    used: boolean;
    closed: boolean;
    timer: 0..DRAIN;
    grp: grp_t;
    s: nsrc_t;
    e: nsrc_t;
    nblk: 1..2;
    fill: array [blk_t] of array [tile_t] of boolean;
    nrel: 0..2;            -- blocks released
    ncons: 0..2;           -- blocks taken by the X-engine
    had: array [tile_t] of boolean;  -- source held the whole group at start
  end;

  ejc_t: record
    free: ring_t;
    fifo: array [0..NENT-1] of rnd_t;
    len: 0..NENT;
    ent: array [rnd_t] of ent_t;
  end;

  vec_t: record
    done: array [tile_t] of boolean;
    have: boolean;
    wait: boolean;
    near: boolean;
    past: boolean;
    force: boolean;
    busy: boolean;
    commit: boolean;
    nack: boolean;
    halt: boolean;
  end;

var
  mode: array [tile_t] of mode_t;
  src: array [tile_t] of src_t;
  inj: array [tile_t] of inj_t;
  net: array [rnd_t] of array [tile_t] of array [cell_t] of flight_t;
  ejc: array [tile_t] of ejc_t;
  shadow: cfg_t;
  shadow_bad: boolean;     -- shadow schedule table is not a permutation
  commit_req: boolean;
  halt_req: boolean;
  commits_left: 0..1;
  halts_left: 0..1;
  deaths_left: 0..1;
  gaps_left: 0..1;
  rest: boolean;           -- toggled while the fabric is idle by rule

-- CONFIGURATION HELPERS

function start_pos(c: cfg_t): pos_t;
begin
  return c.sts * G;
end;

function layout_differs(a: cfg_t; b: cfg_t): boolean;
begin
  return a.s != b.s | a.e != b.e;
end;

-- configuration that group x runs under, seen from one tile
function cfg_of(t: tile_t; x: pos_t): cfg_t;
begin
  if mode[t].armed & x >= start_pos(mode[t].pend) then
    return mode[t].pend;
  end;
  return mode[t].act;
end;

function src_active(t: tile_t; x: pos_t): boolean;
var c: cfg_t;
begin
  if x >= NPOS then
    return false;
  end;
  c := cfg_of(t, x);
  return t < c.s;
end;

function need(t: tile_t; c: cfg_t): ring_t;
begin
  if t < c.e then
    return (P / c.e) * c.s;
  end;
  return 0;
end;

function frame_end(x: pos_t): pos_t;
begin
  if (x / G) * G + G - 1 > NPOS then return NPOS; end;
  return (x / G) * G + G - 1;
end;

function next_frame(x: pos_t): pos_t;
begin
  if frame_end(x) >= NPOS then return NPOS; end;
  return frame_end(x) + 1;
end;

-- STAGING HELPERS

function in_release(s: tile_t; k: slot_t): boolean;
begin
  return mode[s].run & s < mode[s].rs & src[s].stg[k].valid &
         src[s].stg[k].grp = mode[s].grp & src[s].stg[k].rd < NCELL;
end;

function stg_cells(s: tile_t): 0..NSLOT * NCELL * 2;
var n: 0..NSLOT * NCELL * 2;
begin
  n := 0;
  for k: slot_t do
    if src[s].stg[k].valid then
      for c: cell_t do
        if src[s].stg[k].cv[c] then n := n + 1; end;
      end;
    end;
    if src[s].stg[k].rvalid then
      n := n + src[s].stg[k].rcnt;
    end;
  end;
  return n;
end;

-- holds some cell of group x, complete or with its stream closed
function holds(s: tile_t; x: pos_t): boolean;
var k: slot_t; n: ncell_t;
begin
  if x >= NPOS then return false; end;
  k := x % NSLOT;
  n := 0;
  if src[s].stg[k].valid & src[s].stg[k].grp = x & src[s].stg[k].rd = 0 then
    for c: cell_t do
      if src[s].stg[k].cv[c] then n := n + 1; end;
    end;
  elsif src[s].stg[k].rvalid & src[s].stg[k].rgrp = x then
    n := src[s].stg[k].rcnt;
  end;
  if n = 0 then return false; end;
  return n = NCELL | !src[s].up | src[s].nxt > x;
end;

function complete_q(s: tile_t; x: pos_t): boolean;
var k: slot_t;
begin
  k := x % NSLOT;
  return src[s].stg[k].valid & src[s].stg[k].grp = x & src[s].stg[k].rd = 0 &
         forall c: cell_t do src[s].stg[k].cv[c] end;
end;

function holds_any(s: tile_t; x: pos_t): boolean;
var k: slot_t;
begin
  if x >= NPOS then return false; end;
  k := x % NSLOT;
  return (src[s].stg[k].valid & src[s].stg[k].grp = x & src[s].stg[k].rd = 0 &
          exists c: cell_t do src[s].stg[k].cv[c] end) |
         (src[s].stg[k].rvalid & src[s].stg[k].rgrp = x & src[s].stg[k].rcnt > 0);
end;

-- SOURCE BITS

function b_have(s: tile_t): boolean;
begin
  return src_active(s, mode[s].q) & holds(s, mode[s].q);
end;

function b_wait(s: tile_t): boolean;
begin
  return src_active(s, mode[s].q) & src[s].up & src[s].nxt <= mode[s].q &
         !holds(s, mode[s].q);
end;

function b_near(s: tile_t): boolean;
var q: pos_t;
begin
  q := mode[s].q;
  if !src_active(s, q) then return false; end;
  if src[s].up & src[s].nxt <= frame_end(q) then return true; end;
  for x: grp_t do
    if x >= q & x <= frame_end(q) & holds_any(s, x) then return true; end;
  end;
  return false;
end;

function b_past(s: tile_t): boolean;
begin
  return src_active(s, mode[s].q) & src[s].up & src[s].nxt > mode[s].q;
end;

function b_force(s: tile_t): boolean;
begin
  return b_have(s) & stg_cells(s) >= FULL;
end;

-- EJECTOR HELPERS

function ring_layout_differs(t: tile_t; c: cfg_t): boolean;
begin
  for i: 0..NENT-1 do
    if i < ejc[t].len then
      if ejc[t].ent[ejc[t].fifo[i]].s != c.s | ejc[t].ent[ejc[t].fifo[i]].e != c.e then
        return true;
      end;
    end;
  end;
  return false;
end;

function next_num(t: tile_t): rnd_t;
begin
  return (mode[t].num + 1) % NENT;
end;

function b_busy(t: tile_t): boolean;
var c: cfg_t;
begin
  if BUSY_PEND & mode[t].armed then
    c := mode[t].pend;
  else
    c := cfg_of(t, mode[t].q);
  end;
  if need(t, c) = 0 then return false; end;
  return ejc[t].free < need(t, c) | ejc[t].ent[next_num(t)].used;
end;

function b_done(t: tile_t): boolean;
var room: boolean; c: cfg_t;
begin
  room := true;
  if OLD_DONE then
    c := cfg_of(t, mode[t].q);
    room := ejc[t].free >= need(t, c) & !ejc[t].ent[next_num(t)].used;
    if ring_layout_differs(t, c) then
      room := ejc[t].len = 0;
    end;
  end;
  if mode[t].run then
    if t < mode[t].rs then
      return mode[t].slot = LAST & inj[t].cnt = NCELL & room;
    end;
    return mode[t].slot = LAST & room;
  end;
  return room;
end;

function b_nack(t: tile_t): boolean;
var m: mode_t; sp: pos_t; accepted: boolean;
begin
  m := mode[t];
  if !m.nackwin then return false; end;
  if shadow_bad then return true; end;
  sp := start_pos(m.pend);
  accepted := src[t].nxt > sp | (src[t].nxt = sp & src[t].ncell > 0);
  if layout_differs(m.pend, m.act) & accepted then return true; end;
  if (!m.act.run | m.halted) & src[t].nxt >= sp + 2 * G then return true; end;
  return false;
end;

-- RELEASE

procedure mask_check(t: tile_t; r: rnd_t; b: blk_t);
var j: cell_t;
begin
  j := b * ejc[t].ent[r].e + t;
  for s: tile_t do
    if s < ejc[t].ent[r].s & !ejc[t].ent[r].fill[b][s] then
      assert !net[r][s][j].present "drain bound masked a cell still in flight";
      assert !ejc[t].ent[r].had[s] | DRAIN <= LAT "a cell the source held was masked";
    end;
  end;
end;

procedure release(t: tile_t);
var r: rnd_t; stop: boolean; b: blk_t; complete: boolean;
begin
  stop := false;
  for i: 0..NENT-1 do
    if !stop & i < ejc[t].len then
      r := ejc[t].fifo[i];
      alias e: ejc[t].ent[r] do
        while !stop & e.nrel < e.nblk do
          b := e.nrel;
          complete := forall s: tile_t do s >= e.s | e.fill[b][s] end;
          if complete | (e.closed & e.timer >= DRAIN) then
            if !complete then mask_check(t, r, b); end;
            e.nrel := e.nrel + 1;
          else
            stop := true;
          end;
        end;
      end;
    end;
  end;
end;

-- TICK HELPERS

procedure close_round(r: rnd_t; g: grp_t; re: nsrc_t);
var j: cell_t;
begin
  for t: tile_t do
    if inj[t].held then
      j := (t + LAST) % NCELL;
      assert !net[r][t][j].present "cell slot reused in flight";
      net[r][t][j].present := true;
      net[r][t][j].age := 0;
      net[r][t][j].dst := j % re;
      net[r][t][j].grp := g;
      inj[t].held := false;
    end;
    if ejc[t].ent[r].used then
      ejc[t].ent[r].closed := true;
      ejc[t].ent[r].timer := 0;
    end;
  end;
end;

procedure open_round(r: rnd_t; g: grp_t; c: cfg_t);
var n: ring_t;
begin
  for t: tile_t do
    n := need(t, c);
    if n > 0 then
      assert !ejc[t].ent[r].used "round table entry reused while its round is held";
      assert ejc[t].free >= n "ejector ring overrun, unreleased cells overwritten";
      ejc[t].free := ejc[t].free - n;
      alias e: ejc[t].ent[r] do
        e.used := true;
        e.closed := false;
        undefine e.timer;
        e.grp := g;
        e.s := c.s;
        e.e := c.e;
        e.nblk := P / c.e;
        for b: blk_t do
          for s: tile_t do
            e.fill[b][s] := false;
          end;
        end;
        e.nrel := 0;
        e.ncons := 0;
        for s: tile_t do
          e.had[s] := s < c.s & complete_q(s, g);
        end;
      end;
      ejc[t].fifo[ejc[t].len] := r;
      ejc[t].len := ejc[t].len + 1;
    end;
    inj[t].cnt := 0;
    inj[t].held := false;
  end;
end;

procedure flush_inactive(c: cfg_t);
begin
  for s: tile_t do
    if s >= c.s then
      for k: slot_t do
        if !in_release(s, k) then
          src[s].stg[k].valid := false;
          undefine src[s].stg[k].grp;
          undefine src[s].stg[k].cv;
          undefine src[s].stg[k].rd;
          src[s].stg[k].rvalid := false;
          undefine src[s].stg[k].rgrp;
          undefine src[s].stg[k].rcnt;
        end;
      end;
    end;
  end;
end;

procedure activate(var m: mode_t);
begin
  m.act := m.pend;
  undefine m.pend;
  m.pvalid := false;
  m.armed := false;
end;

-- Every tile applies the same rule to its own copy.
procedure decide(var m: mode_t; v: vec_t; shadow_now: cfg_t;
                 var did_close: boolean; var did_start: boolean;
                 var did_activate: boolean);
var all_done: boolean; nack_win: boolean;
begin
  all_done := forall t: tile_t do v.done[t] end;
  did_close := false;
  did_start := false;
  did_activate := false;
  nack_win := m.nackwin;

  -- halt
  if v.halt then m.halted := true; end;

  -- round
  if m.run & m.slot < LAST then
    m.slot := m.slot + 1;
  else
    if m.run & all_done then
      m.run := false;
      m.slot := 0;
      undefine m.grp;
      undefine m.rs;
      undefine m.re;
      did_close := true;
    end;
    if !m.run then
      if m.armed & m.q >= start_pos(m.pend) then
        activate(m);
        did_activate := true;
      end;
      if m.halted | !m.act.run | !all_done | v.busy then
        -- idle slot
      elsif v.wait & !v.force then
        -- idle slot
      elsif v.have then
        m.run := true;
        m.slot := 0;
        m.num := (m.num + 1) % NENT;
        m.grp := m.q;
        m.rs := m.act.s;
        m.re := m.act.e;
        m.q := m.q + 1;
        did_start := true;
      elsif v.near then
        m.q := m.q + 1;
      elsif v.past then
        m.q := next_frame(m.q);
      end;
    end;
  end;

  -- commit, second window
  if nack_win then
    m.nackwin := false;
    if v.nack then
      undefine m.pend;
      m.pvalid := false;
    else
      m.armed := true;
      if !m.act.run | m.halted then
        activate(m);
        m.q := start_pos(m.act);
        m.halted := false;
        did_activate := true;
      end;
    end;
  end;

  -- commit, first window
  if v.commit then
    m.pend := shadow_now;
    m.pvalid := true;
    m.nackwin := true;
  end;
end;

function same_mode(a: mode_t; b: mode_t): boolean;
begin
  if a.act != b.act | a.pvalid != b.pvalid | a.armed != b.armed |
     a.nackwin != b.nackwin | a.halted != b.halted | a.q != b.q |
     a.run != b.run | a.slot != b.slot | a.num != b.num then
    return false;
  end;
  if a.pvalid & a.pend != b.pend then return false; end;
  if a.run & (a.grp != b.grp | a.rs != b.rs | a.re != b.re) then return false; end;
  return true;
end;

function ring_held(t: tile_t): 0..2 * RING;
var n: 0..2 * RING;
begin
  n := 0;
  for r: rnd_t do
    if ejc[t].ent[r].used then
      n := n + (ejc[t].ent[r].nblk - ejc[t].ent[r].ncons) * ejc[t].ent[r].s;
    end;
  end;
  return n;
end;

-- START

startstate "running"
  for t: tile_t do
    mode[t].act.run := true;
    mode[t].act.s := S0;
    mode[t].act.e := E0;
    mode[t].act.sts := 0;
    undefine mode[t].pend;
    mode[t].pvalid := false;
    mode[t].armed := false;
    mode[t].nackwin := false;
    mode[t].halted := false;
    mode[t].q := 0;
    mode[t].run := false;
    mode[t].slot := 0;
    mode[t].num := NENT - 1;
    undefine mode[t].grp;
    undefine mode[t].rs;
    undefine mode[t].re;

    src[t].up := true;
    src[t].nxt := 0;
    src[t].ncell := 0;
    src[t].dropping := false;
    for k: slot_t do
      src[t].stg[k].valid := false;
      undefine src[t].stg[k].grp;
      undefine src[t].stg[k].cv;
      undefine src[t].stg[k].rd;
      src[t].stg[k].rvalid := false;
      undefine src[t].stg[k].rgrp;
      undefine src[t].stg[k].rcnt;
    end;

    inj[t].cnt := 0;
    inj[t].held := false;

    ejc[t].free := RING;
    undefine ejc[t].fifo;
    ejc[t].len := 0;
    for r: rnd_t do
      ejc[t].ent[r].used := false;
      undefine ejc[t].ent[r].closed;
      undefine ejc[t].ent[r].timer;
      undefine ejc[t].ent[r].grp;
      undefine ejc[t].ent[r].s;
      undefine ejc[t].ent[r].e;
      undefine ejc[t].ent[r].nblk;
      undefine ejc[t].ent[r].fill;
      undefine ejc[t].ent[r].nrel;
      undefine ejc[t].ent[r].ncons;
      undefine ejc[t].ent[r].had;
    end;
  end;
  for r: rnd_t do
    for s: tile_t do
      for c: cell_t do
        net[r][s][c].present := false;
        undefine net[r][s][c].age;
        undefine net[r][s][c].dst;
        undefine net[r][s][c].grp;
      end;
    end;
  end;
  shadow := mode[0].act;
  shadow_bad := false;
  commit_req := false;
  halt_req := false;
  commits_left := COMMITS;
  halts_left := HALTS;
  deaths_left := DEATHS;
  gaps_left := GAPS;
  rest := false;
end;

-- SLOT BOUNDARY

rule "tick"
  forall r: rnd_t do forall s: tile_t do forall c: cell_t do
    !net[r][s][c].present | net[r][s][c].age < LAT
  end end end
==>
var
  v: vec_t;
  cl: array [tile_t] of boolean;
  st: array [tile_t] of boolean;
  ac: array [tile_t] of boolean;
  c0: boolean;
  s0: boolean;
  a0: boolean;
  rnum: rnd_t;
  rgrp: grp_t;
  rre: nsrc_t;
  new_num: rnd_t;
begin
  -- load and merge the window
  for t: tile_t do
    v.done[t] := b_done(t);
  end;
  v.have := exists t: tile_t do b_have(t) end;
  v.wait := exists t: tile_t do b_wait(t) end;
  v.near := exists t: tile_t do b_near(t) end;
  v.past := exists t: tile_t do b_past(t) end;
  v.force := exists t: tile_t do b_force(t) end;
  v.busy := exists t: tile_t do b_busy(t) end;
  v.nack := exists t: tile_t do b_nack(t) end;
  v.commit := commit_req;
  v.halt := halt_req;
  commit_req := false;
  halt_req := false;

  -- drain timers of closed rounds
  for t: tile_t do
    for r: rnd_t do
      if ejc[t].ent[r].used then
        if ejc[t].ent[r].closed & ejc[t].ent[r].timer < DRAIN then
          ejc[t].ent[r].timer := ejc[t].ent[r].timer + 1;
        end;
      end;
    end;
  end;

  -- network ageing
  for r: rnd_t do
    for s: tile_t do
      for c: cell_t do
        if net[r][s][c].present then
          net[r][s][c].age := net[r][s][c].age + 1;
        end;
      end;
    end;
  end;

  -- decide at every tile
  rnum := mode[0].num;
  if mode[0].run then
    rgrp := mode[0].grp;
    rre := mode[0].re;
  end;
  for t: tile_t do
    decide(mode[t], v, shadow, cl[t], st[t], ac[t]);
  end;
  c0 := cl[0];
  s0 := st[0];
  a0 := ac[0];
  for t: tile_t do
    assert cl[t] = c0 & st[t] = s0 & ac[t] = a0 "tiles took different decisions";
  end;

  if c0 then close_round(rnum, rgrp, rre); end;
  if a0 then flush_inactive(mode[0].act); end;
  if s0 then
    new_num := mode[0].num;
    for r: rnd_t do
      for s: tile_t do
        for c: cell_t do
          if net[r][s][c].present & r = new_num then
            error "round number reused while a cell of it is in flight";
          end;
        end;
      end;
    end;
    open_round(new_num, mode[0].grp, mode[0].act);
  end;

  for t: tile_t do
    release(t);
  end;
end;

-- INJECTION

ruleset t: tile_t do
rule "inject"
  mode[t].run & t < mode[t].rs & inj[t].cnt <= mode[t].slot & inj[t].cnt < NCELL
==>
var k: ncell_t; j: cell_t; x: grp_t; sl: slot_t; hit: boolean; r: rnd_t;
begin
  k := inj[t].cnt;
  j := (t + k) % NCELL;
  x := mode[t].grp;
  sl := x % NSLOT;
  r := mode[t].num;
  hit := false;
  alias h: src[t].stg[sl] do
    if h.valid & h.grp = x then
      hit := h.cv[j];
      h.cv[j] := false;
      h.rd := h.rd + 1;
      if h.rd = NCELL then
        -- release done, the refill becomes the slot's group
        if h.rvalid then
          h.grp := h.rgrp;
          for c: cell_t do
            h.cv[c] := c < h.rcnt;
          end;
          h.rd := 0;
          h.rvalid := false;
          undefine h.rgrp;
          undefine h.rcnt;
        else
          h.valid := false;
          undefine h.grp;
          undefine h.cv;
          undefine h.rd;
        end;
      end;
    end;
  end;
  if k < LAST then
    if hit then
      assert !net[r][t][j].present "cell slot reused in flight";
      net[r][t][j].present := true;
      net[r][t][j].age := 0;
      net[r][t][j].dst := j % mode[t].re;
      net[r][t][j].grp := x;
    end;
  else
    inj[t].held := hit;
  end;
  inj[t].cnt := k + 1;
end;
end;

-- NETWORK DELIVERY

ruleset r: rnd_t; s: tile_t; c: cell_t do
rule "deliver"
  net[r][s][c].present
==>
var d: tile_t; b: blk_t;
begin
  d := net[r][s][c].dst;
  alias e: ejc[d].ent[r] do
    if !e.used then
      assert DRAIN <= LAT "cell for a round the ejector no longer holds";
    else
    assert e.grp = net[r][s][c].grp "cell of another group in this round slot";
    assert s < e.s "cell from a source outside the round's layout";
    assert c % e.e = d "cell at the wrong egress for the round's layout";
    b := c / e.e;
    if b < e.nrel then
      -- arrived after its block was released
      assert DRAIN <= LAT "cell arrived after the drain bound";
    else
      assert !e.fill[b][s] "duplicate cell";
      e.fill[b][s] := true;
    end;
    end;
  end;
  net[r][s][c].present := false;
  undefine net[r][s][c].age;
  undefine net[r][s][c].dst;
  undefine net[r][s][c].grp;
  release(d);
end;
end;

-- X-ENGINE

ruleset t: tile_t do
rule "egress takes a block"
  ejc[t].len > 0 & ejc[t].ent[ejc[t].fifo[0]].ncons < ejc[t].ent[ejc[t].fifo[0]].nrel
==>
var r: rnd_t;
begin
  r := ejc[t].fifo[0];
  alias e: ejc[t].ent[r] do
    e.ncons := e.ncons + 1;
    ejc[t].free := ejc[t].free + e.s;
    if e.ncons = e.nblk then
      e.used := false;
      undefine e.closed;
      undefine e.timer;
      undefine e.grp;
      undefine e.s;
      undefine e.e;
      undefine e.nblk;
      undefine e.fill;
      undefine e.nrel;
      undefine e.ncons;
      undefine e.had;
      for i: 0..NENT-2 do
        if i + 1 < ejc[t].len then
          ejc[t].fifo[i] := ejc[t].fifo[i + 1];
        end;
      end;
      ejc[t].len := ejc[t].len - 1;
      undefine ejc[t].fifo[ejc[t].len];
    end;
  end;
end;
end;

-- F-ENGINES

ruleset s: tile_t do
rule "cell arrives"
  src[s].up & src[s].nxt < NPOS
==>
var x: grp_t; c: cell_t; k: slot_t; q: pos_t; drop: boolean;
begin
  x := src[s].nxt;
  c := src[s].ncell;
  q := mode[s].q;
  drop := src[s].dropping;
  if c = NCELL - 1 then
    src[s].nxt := x + 1;
    src[s].ncell := 0;
    src[s].dropping := false;
  else
    src[s].ncell := c + 1;
  end;
  k := x % NSLOT;
  if !src_active(s, x) | drop | x < q then
    -- inactive port, dropped group or late group
  else
    alias h: src[s].stg[k] do
      if h.valid & h.grp = x & h.rd = 0 then
        h.cv[c] := true;
      elsif h.valid & in_release(s, k) then
        if h.rvalid & h.rgrp != x then
          src[s].dropping := c < NCELL - 1;
        elsif h.rd > c then
          if !h.rvalid then
            assert c = 0 "refill must start at its first cell";
            h.rvalid := true;
            h.rgrp := x;
            h.rcnt := 0;
          end;
          h.rcnt := h.rcnt + 1;
        else
          -- read c has not happened, drop the rest as overflow
          src[s].dropping := c < NCELL - 1;
        end;
      elsif h.valid & h.grp >= q then
        src[s].dropping := c < NCELL - 1;
      else
        h.valid := true;
        h.grp := x;
        for cc: cell_t do
          h.cv[cc] := cc = c;
        end;
        h.rd := 0;
        h.rvalid := false;
        undefine h.rgrp;
        undefine h.rcnt;
      end;
      if h.valid & h.rvalid then
        assert h.rcnt <= h.rd "refill overwrote an unread cell";
      end;
    end;
  end;
end;

rule "F-engine dies"
  src[s].up & deaths_left > 0
==>
begin
  src[s].up := false;
  deaths_left := 0;
end;

rule "F-engine skips to the next frame"
  src[s].up & gaps_left > 0 & src[s].nxt < NPOS
==>
begin
  src[s].nxt := next_frame(src[s].nxt);
  src[s].ncell := 0;
  src[s].dropping := false;
  gaps_left := 0;
end;
end;

-- CONTROL

ruleset bad: boolean do
rule "commit"
  commits_left > 0 & !commit_req & (!bad | BAD_TABLE) &
  forall t: tile_t do !mode[t].pvalid end
==>
begin
  shadow.run := true;
  shadow.s := CS;
  shadow.e := CE;
  shadow.sts := 1;
  shadow_bad := bad;
  commit_req := true;
  commits_left := 0;
end;
end;

rule "halt"
  halts_left > 0 & !halt_req
==>
begin
  halt_req := true;
  halts_left := 0;
end;

-- PROGRESS

-- A state in which only the slot boundary can fire and changes nothing is a deadlock.
-- The fabric may rest only when it is idle by rule and holds no data.
function idle_by_rule(): boolean;
begin
  return !mode[0].run &
         (mode[0].halted | !mode[0].act.run |
          forall t: tile_t do !b_have(t) & !b_wait(t) & !b_near(t) & !b_past(t) end) &
         forall t: tile_t do ejc[t].len = 0 end &
         forall r: rnd_t do forall s: tile_t do forall c: cell_t do
           !net[r][s][c].present
         end end end;
end;

rule "rest"
  idle_by_rule()
==>
begin
  rest := !rest;
end;

-- PROPERTIES

invariant "every tile holds the same mode state"
  forall t: tile_t do same_mode(mode[t], mode[0]) end;

invariant "ring accounting"
  forall t: tile_t do ejc[t].free + ring_held(t) = RING end;

invariant "released blocks stay in order"
  forall t: tile_t do forall i: 0..NENT-2 do
    (i + 1 < ejc[t].len) ->
      (ejc[t].ent[ejc[t].fifo[i + 1]].nrel = 0 |
       ejc[t].ent[ejc[t].fifo[i]].nrel = ejc[t].ent[ejc[t].fifo[i]].nblk)
  end end;

invariant "drain bound releases a closed round"
  forall t: tile_t do forall r: rnd_t do
    (ejc[t].ent[r].used & ejc[t].ent[r].closed & ejc[t].ent[r].timer >= DRAIN) ->
      ejc[t].ent[r].nrel = ejc[t].ent[r].nblk
  end end;

