-- One VN0 input VC of the router and one output with two downstream VCs, cycle by cycle,
-- with lookahead bypass, credits and the hold of buffered heads.

const
  NF: 5;           -- flits per cell, head and four payload flits
  D: 6;            -- input VC depth, one whole cell
  D2: 6;           -- downstream VC depth, one whole cell

  -- Bypass rule switch. false is the rule of the router. true drops the conditions on
  -- the flit's own VC (empty, not being written, cell not already buffered), which is
  -- the rule that swapped payload flits.
  WEAK_BYPASS: false;

  -- Hold switch. false is the router: in the cycle after a lookahead head took a VC at
  -- the output, buffered heads are not granted there. true drops the hold.
  NO_HOLD: false;

type
  idx_t: 0..NF-1;
  cell_t: 0..1;
  buf_i: 0..D-1;
  ovc_t: 0..1;
  st_t: enum { ST_NONE, ST_BUF, ST_BYPASS, ST_OTHER };
  -- What the other inputs do at the output in a cycle: nothing, a buffered flit or a
  -- lookahead of a packet that already holds its VC, or a head that takes a free VC,
  -- buffered or on the bypass.
  other_t: enum { OT_NONE, OT_BUF, OT_LA, OT_BUF_HEAD, OT_LA_HEAD };
  owner_t: enum { OWN_NONE, OWN_MINE, OWN_OTHER };

  flit_t: record
    cell: cell_t;
    idx: idx_t;
    ready: boolean;      -- written in an earlier cycle, may request the output
  end;

  dvc_t: record
    cred: 0..D2;         -- credits at the output for the flits of this input
    ret: boolean;        -- credit on its way back
    occ: 0..D2;          -- flits of this input in the downstream VC
    owner: owner_t;      -- packet that holds the VC
  end;

var
  -- upstream router or injector
  up_cell: cell_t;
  up_idx: idx_t;
  up_cred: 0..D;
  up_ret: boolean;       -- credit on its way back upstream

  -- link into the router
  la_valid: boolean;     -- lookahead, its flit arrives next cycle
  la_cell: cell_t;
  la_idx: idx_t;
  fin_valid: boolean;    -- flit arriving this cycle
  fin_cell: cell_t;
  fin_idx: idx_t;

  -- input VC tables
  buf: array [buf_i] of flit_t;
  buf_len: 0..D;
  cell_in_buf: boolean;  -- a flit of the arriving cell went through the buffer
  vc_held: boolean;      -- downstream VC allocated to this input VC
  my_ovc: ovc_t;         -- which one
  sai_req: boolean;      -- SA-I picked the front flit for SA-O in this cycle
  sai_need_va: boolean;  -- and it is a head that needs a VC
  st: st_t;              -- switch traversal granted for the next cycle
  st_ovc: ovc_t;
  br_cell: cell_t;       -- buffered flit read for that traversal
  br_idx: idx_t;

  -- output
  dvc: array [ovc_t] of dvc_t;
  la_took: boolean;      -- a lookahead head took a VC here in the last cycle
  dn_cell: cell_t;       -- next flit of this input the downstream expects
  dn_idx: idx_t;

startstate "reset"
begin
  up_cell := 0;
  up_idx := 0;
  up_cred := D;
  up_ret := false;
  la_valid := false;
  undefine la_cell;
  undefine la_idx;
  fin_valid := false;
  undefine fin_cell;
  undefine fin_idx;
  undefine buf;
  buf_len := 0;
  cell_in_buf := false;
  vc_held := false;
  undefine my_ovc;
  sai_req := false;
  sai_need_va := false;
  st := ST_NONE;
  undefine st_ovc;
  undefine br_cell;
  undefine br_idx;
  for v: ovc_t do
    dvc[v].cred := D2;
    dvc[v].ret := false;
    dvc[v].occ := 0;
    dvc[v].owner := OWN_NONE;
  end;
  la_took := false;
  dn_cell := 0;
  dn_idx := 0;
end;

function vc_free(v: ovc_t): boolean;
begin
  return dvc[v].owner = OWN_NONE & dvc[v].cred = D2;
end;

function any_free(): boolean;
begin
  return vc_free(0) | vc_free(1);
end;

-- VC allocation takes VC0 when it is free, else VC1.
function va_vc(): ovc_t;
begin
  if vc_free(0) then return 0; else return 1; end;
end;

procedure take_vc(v: ovc_t; who: owner_t);
begin
  assert vc_free(v) "head allocated a downstream VC that is not free";
  dvc[v].owner := who;
end;

-- A grant takes the credit, and the flit reaches the downstream VC in the next cycle.
procedure take_credit(v: ovc_t);
begin
  assert dvc[v].cred > 0 "flit granted without a downstream credit";
  dvc[v].cred := dvc[v].cred - 1;
end;

procedure deliver(c: cell_t; i: idx_t; v: ovc_t);
begin
  assert c = dn_cell & i = dn_idx "flit lost, duplicated or out of order";
  assert dvc[v].owner = OWN_MINE "flit sent into a VC its packet does not hold";
  dvc[v].occ := dvc[v].occ + 1;
  if i = NF - 1 then
    dn_idx := 0;
    dn_cell := 1 - dn_cell;
  else
    dn_idx := i + 1;
  end;
end;

-- One clock cycle. The ruleset picks the inputs of the cycle: upstream sends a lookahead,
-- what the other inputs do at the output, which of two requests of one class wins, which
-- downstream VC drains a flit of this input, and whether the other packet releases its VC.
ruleset send: boolean; other: other_t; mine_wins: boolean; drain: boolean; drain_vc: ovc_t;
    release: boolean do
rule "cycle"
  !(mine_wins & other = OT_NONE) & !(drain & dvc[drain_vc].occ = 0)
  & !(release & dvc[0].owner != OWN_OTHER & dvc[1].owner != OWN_OTHER)
==>
var
  bypass_now: boolean;
  writing: boolean;
  req_buf: boolean;
  any_req: boolean;
  can_la: boolean;
  next_st: st_t;
  other_buf: boolean;
  other_la: boolean;
  took_now: boolean;
  front_ready: boolean;
  front_head: boolean;
  v: ovc_t;
begin
  -- credits returned last cycle reach upstream and the output
  if up_ret then
    up_cred := up_cred + 1;
    up_ret := false;
  end;
  for w: ovc_t do
    if dvc[w].ret then
      dvc[w].cred := dvc[w].cred + 1;
      dvc[w].ret := false;
    end;
  end;

  -- ST of the grant made last cycle. The buffer entry was freed at the grant, so its credit
  -- is on the wire now. A bypassing flit frees its credit as it crosses, for the next cycle.
  -- A tail releases its VC as it crosses.
  bypass_now := st = ST_BYPASS;
  if st = ST_BUF then
    deliver(br_cell, br_idx, st_ovc);
    if br_idx = NF - 1 then dvc[st_ovc].owner := OWN_NONE; end;
    undefine br_cell;
    undefine br_idx;
  elsif st = ST_BYPASS then
    assert fin_valid "bypass granted with no flit arriving";
    deliver(fin_cell, fin_idx, st_ovc);
    if fin_idx = NF - 1 then dvc[st_ovc].owner := OWN_NONE; end;
    assert !up_ret "two credits in one cycle";
    up_ret := true;
  end;
  undefine st_ovc;

  -- BW of an arriving flit that did not bypass
  writing := false;
  if fin_valid & !bypass_now then
    assert buf_len < D "input VC overrun";
    buf[buf_len].cell := fin_cell;
    buf[buf_len].idx := fin_idx;
    buf[buf_len].ready := false;
    buf_len := buf_len + 1;
    writing := true;
    cell_in_buf := fin_idx != NF - 1;
  elsif fin_valid & fin_idx = NF - 1 then
    cell_in_buf := false;
  end;
  fin_valid := false;
  undefine fin_cell;
  undefine fin_idx;

  -- SA-O of the buffered requests. The request was picked by SA-I in the last cycle. A head
  -- that needs a VC is held for the cycle after a lookahead head took a VC here, because
  -- SA-I did not see that take.
  req_buf := sai_req & !(sai_need_va & la_took & !NO_HOLD);
  other_buf := other = OT_BUF | other = OT_BUF_HEAD & any_free();
  any_req := req_buf | other_buf;
  next_st := ST_NONE;
  took_now := false;
  if req_buf & (!other_buf | mine_wins) then
    assert buf_len > 0 & buf[0].ready "request without a buffered flit";
    next_st := ST_BUF;
    if sai_need_va then
      v := va_vc();
      take_vc(v, OWN_MINE);
      my_ovc := v;
      vc_held := true;
    end;
    st_ovc := my_ovc;
    take_credit(my_ovc);
    br_cell := buf[0].cell;
    br_idx := buf[0].idx;
    if buf[0].idx = NF - 1 then vc_held := false; end;
    for i: buf_i do
      if i + 1 < buf_len then
        buf[i] := buf[i + 1];
      end;
    end;
    buf_len := buf_len - 1;
    undefine buf[buf_len];
    assert !up_ret "two credits in one cycle";
    up_ret := true;
  elsif other_buf then
    next_st := ST_OTHER;
    if other = OT_BUF_HEAD then
      take_vc(va_vc(), OWN_OTHER);
    end;
  end;

  -- SA-I for the next cycle, from the state after the buffered grants and before the
  -- lookahead takes of this cycle. A head needs a free VC, a payload flit a credit.
  front_ready := buf_len > 0;
  front_head := false;
  sai_req := false;
  sai_need_va := false;
  if front_ready then
    front_head := buf[0].idx = 0;
    if front_head then
      sai_req := !vc_held & any_free();
      sai_need_va := true;
    else
      sai_req := vc_held & dvc[my_ovc].cred > 0;
    end;
  end;

  -- SA-O of the lookaheads, only where no buffered flit requests the output. A head needs
  -- a free VC, a payload lookahead two credits.
  can_la := false;
  if la_valid then
    if la_idx = 0 then
      can_la := !vc_held & any_free();
    else
      can_la := vc_held & dvc[my_ovc].cred > 1;
    end;
    if !WEAK_BYPASS then
      can_la := can_la & buf_len = 0 & !writing & !cell_in_buf;
    end;
  end;
  other_la := other = OT_LA | other = OT_LA_HEAD & any_free();
  if !any_req then
    if can_la & (!other_la | mine_wins) then
      next_st := ST_BYPASS;
      if la_idx = 0 then
        v := va_vc();
        take_vc(v, OWN_MINE);
        my_ovc := v;
        vc_held := true;
        took_now := true;
      end;
      st_ovc := my_ovc;
      take_credit(my_ovc);
      if la_idx = NF - 1 then vc_held := false; end;
    elsif other_la then
      next_st := ST_OTHER;
      if other = OT_LA_HEAD then
        take_vc(va_vc(), OWN_OTHER);
        took_now := true;
      end;
    end;
  end;
  st := next_st;
  la_took := took_now;

  -- buffered flits become eligible from the next cycle
  for i: buf_i do
    if i < buf_len then
      buf[i].ready := true;
    end;
  end;

  -- link: the lookahead's flit arrives next cycle
  if la_valid then
    fin_valid := true;
    fin_cell := la_cell;
    fin_idx := la_idx;
  end;
  la_valid := false;
  undefine la_cell;
  undefine la_idx;

  -- upstream: maybe a new lookahead
  if send & up_cred > 0 & (up_idx != 0 | up_cred = D) then
    la_valid := true;
    la_cell := up_cell;
    la_idx := up_idx;
    up_cred := up_cred - 1;
    if up_idx = NF - 1 then
      up_idx := 0;
      up_cell := 1 - up_cell;
    else
      up_idx := up_idx + 1;
    end;
  end;

  -- downstream: a flit of this input leaves its VC, and the other packet may release its VC
  if drain then
    dvc[drain_vc].occ := dvc[drain_vc].occ - 1;
    dvc[drain_vc].ret := true;
  end;
  if release then
    for w: ovc_t do
      if dvc[w].owner = OWN_OTHER then
        dvc[w].owner := OWN_NONE;
      end;
    end;
  end;
end;
end;

invariant "input credits conserved"
  up_cred + (up_ret ? 1 : 0) + (la_valid ? 1 : 0) + (fin_valid ? 1 : 0) + buf_len = D;

invariant "buffer read register holds the granted flit"
  (st = ST_BUF) = !isundefined(br_cell);

invariant "output credits conserved"
  forall v: ovc_t do
    dvc[v].cred + (dvc[v].ret ? 1 : 0) + dvc[v].occ + ((st = ST_BUF | st = ST_BYPASS) & !isundefined(st_ovc) & st_ovc = v ? 1 : 0) = D2
  end;

invariant "bypass only for an arriving flit"
  st = ST_BYPASS -> fin_valid;

invariant "one packet per downstream VC"
  vc_held -> dvc[my_ovc].owner = OWN_MINE;

liveness "the router drains"
  buf_len = 0 & !fin_valid & !la_valid & st = ST_NONE & dvc[0].occ = 0 & dvc[1].occ = 0;
