const
  NF: 5;           -- flits per cell, head and four payload flits
  D: 6;            -- input VC depth, one whole cell
  D2: 6;           -- downstream VC depth, one whole cell
  NV: 2;           -- downstream VN0 VCs per output

  -- Output 0 is the cell's own route, output 1 the route toward BF_TILE. A forking cell
  -- leaves on both, any other cell on output 0 only.

  -- Free switch. false is the plan: a place is freed when both branches have read it.
  -- true frees it when either branch has read it.
  FREE_ON_ONE: false;

  -- Fork bypass switch. false is the plan: a lookahead whose two outputs differ is refused
  -- the bypass. true lets it bid for output 0 as a cell that does not fork.
  FORK_BYPASS: false;

  -- Sink switch. false is the plan: both sinks always drain in the end. true stops the
  -- sink behind output 1, as a beamformer ejector that holds its copies would.
  STALL_BF: false;

  -- Switches as in the router input VC model. WEAK_BYPASS drops the conditions on the
  -- flit's own VC from the bypass rule, NO_HOLD the hold of buffered heads.
  WEAK_BYPASS: false;
  NO_HOLD: false;

type
  idx_t: 0..NF-1;
  cell_t: 0..1;
  buf_i: 0..D-1;
  out_t: 0..1;
  ovc_t: 0..NV-1;
  st_t: enum { ST_NONE, ST_BUF, ST_BYPASS };
  -- What the other inputs do at one output in a cycle: nothing, a buffered flit or a
  -- lookahead of a packet that already holds its VC, or a head that takes a free VC,
  -- buffered or on the bypass.
  other_t: enum { OT_NONE, OT_BUF, OT_LA, OT_BUF_HEAD, OT_LA_HEAD };
  owner_t: enum { OWN_NONE, OWN_MINE, OWN_OTHER };

  flit_t: record
    cell: cell_t;
    idx: idx_t;
  end;

  dvc_t: record
    cred: 0..D2;         -- credits at the output for the flits of this input
    ret: boolean;        -- credit on its way back
    occ: 0..D2;          -- flits of this input in the downstream VC
    owner: owner_t;      -- packet that holds the VC
  end;

  branch_t: record
    rd: 0..D;            -- buffered flits this branch has read and that are not freed
    vc_held: boolean;    -- downstream VC allocated to this branch
    my_ovc: ovc_t;       -- which one
    sai_req: boolean;    -- SA-I picked this branch's next flit for SA-O in this cycle
    sai_need_va: boolean; -- and it is a head that needs a VC
    st: st_t;            -- switch traversal granted for the next cycle
    st_ovc: ovc_t;
    out_flit: flit_t;    -- flit read for that traversal
    la_took: boolean;    -- a lookahead head took a VC at this output in the last cycle
    dvc: array [ovc_t] of dvc_t;
    owed: boolean;       -- a cell for this output has been sent and not fully delivered
    dn_cell: cell_t;     -- next flit the downstream expects
    dn_idx: idx_t;
  end;

var
  -- upstream router or injector
  up_cell: cell_t;
  up_idx: idx_t;
  up_cred: 0..D;
  up_ret: boolean;       -- credit on its way back upstream
  cell_fork: boolean;    -- the cell now in flight into the VC forks here

  -- link into the router
  la_valid: boolean;     -- lookahead, its flit arrives next cycle
  la_flit: flit_t;
  fin_valid: boolean;    -- flit arriving this cycle
  fin_flit: flit_t;

  -- input VC
  buf: array [buf_i] of flit_t;
  buf_len: 0..D;
  cell_in_buf: boolean;  -- a flit of the arriving cell went through the buffer
  free_next: flit_t;     -- flit whose place or credit is freed next

  -- branches, indexed by output
  br: array [out_t] of branch_t;

startstate "reset"
begin
  up_cell := 0;
  up_idx := 0;
  up_cred := D;
  up_ret := false;
  cell_fork := false;
  la_valid := false;
  undefine la_flit;
  fin_valid := false;
  undefine fin_flit;
  undefine buf;
  buf_len := 0;
  cell_in_buf := false;
  free_next.cell := 0;
  free_next.idx := 0;
  for o: out_t do
    br[o].rd := 0;
    br[o].vc_held := false;
    undefine br[o].my_ovc;
    br[o].sai_req := false;
    br[o].sai_need_va := false;
    br[o].st := ST_NONE;
    undefine br[o].st_ovc;
    undefine br[o].out_flit;
    br[o].la_took := false;
    for v: ovc_t do
      br[o].dvc[v].cred := D2;
      br[o].dvc[v].ret := false;
      br[o].dvc[v].occ := 0;
      br[o].dvc[v].owner := OWN_NONE;
    end;
    br[o].owed := false;
    undefine br[o].dn_cell;
    br[o].dn_idx := 0;
  end;
end;

-- HELPERS

-- Output o carries the cell now in the VC.
function on_route(o: out_t): boolean;
begin
  return o = 0 | cell_fork;
end;

function vc_free(o: out_t; v: ovc_t): boolean;
begin
  return br[o].dvc[v].owner = OWN_NONE & br[o].dvc[v].cred = D2;
end;

function any_free(o: out_t): boolean;
begin
  return exists v: ovc_t do vc_free(o, v) end;
end;

-- A VC of output o will be free once the credits on their way back have arrived.
function free_soon(o: out_t): boolean;
begin
  return exists v: ovc_t do
    br[o].dvc[v].owner = OWN_NONE & br[o].dvc[v].cred + (br[o].dvc[v].ret ? 1 : 0) = D2
  end;
end;

-- VC allocation takes the lowest free VC, so VC0 when it is free.
function va_vc(o: out_t): ovc_t;
var
  pick: ovc_t;
begin
  pick := NV - 1;
  for v: ovc_t do
    if vc_free(o, NV - 1 - v) then pick := NV - 1 - v; end;
  end;
  return pick;
end;

procedure take_vc(o: out_t; v: ovc_t; who: owner_t);
begin
  assert vc_free(o, v) "head allocated a downstream VC that is not free";
  br[o].dvc[v].owner := who;
end;

procedure take_credit(o: out_t; v: ovc_t);
begin
  assert br[o].dvc[v].cred > 0 "flit granted without a downstream credit";
  br[o].dvc[v].cred := br[o].dvc[v].cred - 1;
end;

-- A head of this input takes a VC at output o.
procedure alloc_mine(o: out_t);
var
  v: ovc_t;
begin
  v := va_vc(o);
  take_vc(o, v, OWN_MINE);
  br[o].my_ovc := v;
  br[o].vc_held := true;
end;

procedure deliver(o: out_t; f: flit_t; v: ovc_t);
begin
  assert br[o].owed & f.cell = br[o].dn_cell & f.idx = br[o].dn_idx
    "flit lost, duplicated or out of order on a branch";
  assert br[o].dvc[v].owner = OWN_MINE "flit sent into a VC its packet does not hold";
  br[o].dvc[v].occ := br[o].dvc[v].occ + 1;
  if f.idx = NF - 1 then
    br[o].owed := false;
    undefine br[o].dn_cell;
    br[o].dn_idx := 0;
    br[o].dvc[v].owner := OWN_NONE;
  else
    br[o].dn_idx := f.idx + 1;
  end;
end;

-- A flit's place in the input VC, or for a bypassing flit its credit, is freed.
procedure free_place(f: flit_t);
begin
  assert f.cell = free_next.cell & f.idx = free_next.idx
    "input VC place freed twice or out of order";
  assert !up_ret "two credits in one cycle";
  up_ret := true;
  if f.idx = NF - 1 then
    cell_fork := false;
    free_next.idx := 0;
    free_next.cell := 1 - f.cell;
  else
    free_next.idx := f.idx + 1;
  end;
end;

-- CYCLE

-- One clock cycle. The ruleset picks the inputs of the cycle: what the other inputs do at
-- each output, which of two requests of one class wins at each output, and which branch
-- SA-I picks when both could go with different flits. Choices that cannot change the
-- outcome in a state are cut by the guard. Upstream, the downstream sinks and the other
-- packets' releases act between cycles, in the rules below.
ruleset other0: other_t; other1: other_t; wins0: boolean; wins1: boolean; pick: out_t do
rule "cycle"
  !(wins0 & (other0 = OT_NONE | !br[0].sai_req & !la_valid))
  & !(wins1 & (other1 = OT_NONE | !br[1].sai_req))
  & !(other0 = OT_BUF & !br[0].sai_req & !la_valid)
  & !(other0 = OT_LA & !la_valid)
  & !(other1 = OT_BUF & !br[1].sai_req)
  & other1 != OT_LA
  & !((other0 = OT_BUF_HEAD | other0 = OT_LA_HEAD) & !free_soon(0))
  & !((other1 = OT_BUF_HEAD | other1 = OT_LA_HEAD) & !free_soon(1))
  & !(pick = 1 & !(cell_fork & buf_len > 0))
==>
var
  other: array [out_t] of other_t;
  wins: array [out_t] of boolean;
  bypass_now: boolean;
  writing: boolean;
  req_buf: array [out_t] of boolean;
  other_buf: array [out_t] of boolean;
  other_la: array [out_t] of boolean;
  any_req: array [out_t] of boolean;
  next_st: array [out_t] of st_t;
  took_now: array [out_t] of boolean;
  cand: array [out_t] of boolean;
  can_la: boolean;
  freeing: boolean;
  f: flit_t;
begin
  other[0] := other0;
  other[1] := other1;
  wins[0] := wins0;
  wins[1] := wins1;

  -- credit returns of the last cycle
  if up_ret then
    up_cred := up_cred + 1;
    up_ret := false;
  end;
  for o: out_t do
    for v: ovc_t do
      if br[o].dvc[v].ret then
        br[o].dvc[v].cred := br[o].dvc[v].cred + 1;
        br[o].dvc[v].ret := false;
      end;
    end;
  end;

  -- ST of last cycle's grants. A tail releases its VC as it crosses. A bypassing flit
  -- returns its credit now, as if written and read at once.
  bypass_now := false;
  for o: out_t do
    if br[o].st = ST_BUF then
      deliver(o, br[o].out_flit, br[o].st_ovc);
    elsif br[o].st = ST_BYPASS then
      assert fin_valid "bypass granted with no flit arriving";
      deliver(o, fin_flit, br[o].st_ovc);
      free_place(fin_flit);
      bypass_now := true;
    end;
    br[o].st := ST_NONE;
    undefine br[o].st_ovc;
    undefine br[o].out_flit;
  end;

  -- BW of an arriving flit that did not bypass
  writing := false;
  if fin_valid & !bypass_now then
    assert buf_len < D "input VC overrun";
    buf[buf_len] := fin_flit;
    buf_len := buf_len + 1;
    writing := true;
    cell_in_buf := fin_flit.idx != NF - 1;
  elsif fin_valid & fin_flit.idx = NF - 1 then
    cell_in_buf := false;
  end;
  fin_valid := false;
  undefine fin_flit;

  -- SA-O of the buffered requests, each output on its own. A head that needs a VC is held
  -- in the cycle after a lookahead head took a VC at that output.
  for o: out_t do
    next_st[o] := ST_NONE;
    took_now[o] := false;
    req_buf[o] := br[o].sai_req & !(br[o].sai_need_va & br[o].la_took & !NO_HOLD);
    other_buf[o] := other[o] = OT_BUF | other[o] = OT_BUF_HEAD & any_free(o);
    any_req[o] := req_buf[o] | other_buf[o];
    if req_buf[o] & (!other_buf[o] | wins[o]) then
      assert br[o].rd < buf_len "request without a buffered flit";
      f := buf[br[o].rd];
      if br[o].sai_need_va then
        alloc_mine(o);
      end;
      next_st[o] := ST_BUF;
      br[o].st_ovc := br[o].my_ovc;
      take_credit(o, br[o].my_ovc);
      br[o].out_flit := f;
      if f.idx = NF - 1 then
        br[o].vc_held := false;
        undefine br[o].my_ovc;
      end;
      br[o].rd := br[o].rd + 1;
    elsif other_buf[o] & other[o] = OT_BUF_HEAD then
      take_vc(o, va_vc(o), OWN_OTHER);
    end;
  end;

  -- free the oldest place once every branch of its cell has read it
  if buf_len > 0 then
    if FREE_ON_ONE then
      freeing := br[0].rd > 0 | cell_fork & br[1].rd > 0;
    else
      freeing := br[0].rd > 0 & (!cell_fork | br[1].rd > 0);
    end;
    if freeing then
      free_place(buf[0]);
      for i: buf_i do
        if i + 1 < buf_len then
          buf[i] := buf[i + 1];
        end;
      end;
      buf_len := buf_len - 1;
      undefine buf[buf_len];
      for o: out_t do
        if br[o].rd > 0 then br[o].rd := br[o].rd - 1; end;
      end;
    end;
  end;

  -- SA-I for the next cycle, from the state after the buffered grants. A branch can go
  -- if its next flit is a head and a VC is free, or a payload flit and it has a credit.
  -- The input has one read register, so both branches are picked only for one flit.
  for o: out_t do
    cand[o] := false;
    if on_route(o) & br[o].rd < buf_len then
      if buf[br[o].rd].idx = 0 then
        cand[o] := !br[o].vc_held & any_free(o);
      else
        cand[o] := br[o].vc_held & br[o].dvc[br[o].my_ovc].cred > 0;
      end;
    end;
  end;
  if cand[0] & cand[1] & br[0].rd != br[1].rd then
    cand[1 - pick] := false;
  end;
  for o: out_t do
    br[o].sai_req := cand[o];
    br[o].sai_need_va := cand[o] & buf[br[o].rd].idx = 0;
  end;

  -- SA-O of the lookaheads, only at outputs where no buffered flit requests. The head
  -- lookahead of a forking cell is refused, so the head is written into the VC. Its payload
  -- lookaheads are refused by the rule for a cell that is already buffered. A head needs a
  -- free VC, a payload lookahead two credits.
  can_la := false;
  if la_valid & !(la_flit.idx = 0 & cell_fork & !FORK_BYPASS) then
    if la_flit.idx = 0 then
      can_la := !br[0].vc_held & any_free(0);
    else
      can_la := br[0].vc_held & br[0].dvc[br[0].my_ovc].cred > 1;
    end;
    if !WEAK_BYPASS then
      can_la := can_la & buf_len = 0 & !writing & !cell_in_buf;
    end;
  end;
  for o: out_t do
    other_la[o] := other[o] = OT_LA | other[o] = OT_LA_HEAD & any_free(o);
    if !any_req[o] then
      if o = 0 & can_la & (!other_la[o] | wins[o]) then
        next_st[o] := ST_BYPASS;
        if la_flit.idx = 0 then
          alloc_mine(o);
          took_now[o] := true;
        end;
        br[o].st_ovc := br[o].my_ovc;
        take_credit(o, br[o].my_ovc);
        if la_flit.idx = NF - 1 then
          br[o].vc_held := false;
          undefine br[o].my_ovc;
        end;
      elsif other_la[o] & other[o] = OT_LA_HEAD then
        take_vc(o, va_vc(o), OWN_OTHER);
        took_now[o] := true;
      end;
    end;
    br[o].st := next_st[o];
    br[o].la_took := took_now[o];
  end;

  -- link: the lookahead's flit arrives next cycle
  if la_valid then
    fin_valid := true;
    fin_flit := la_flit;
  end;
  la_valid := false;
  undefine la_flit;
end;
end;

-- UPSTREAM

-- Upstream sends a lookahead at the end of a cycle, a head only into an empty VC, and
-- decides for a head whether its cell forks here.
ruleset fork: boolean do
rule "send"
  !la_valid & up_cred > 0 & (up_idx != 0 | up_cred = D) & !(fork & up_idx != 0)
==>
begin
  if up_idx = 0 then
    cell_fork := fork;
    for o: out_t do
      if on_route(o) then
        assert !br[o].owed "cell lost on a branch";
        br[o].owed := true;
        br[o].dn_cell := up_cell;
      end;
    end;
  end;
  la_valid := true;
  la_flit.cell := up_cell;
  la_flit.idx := up_idx;
  up_cred := up_cred - 1;
  if up_idx = NF - 1 then
    up_idx := 0;
    up_cell := 1 - up_cell;
  else
    up_idx := up_idx + 1;
  end;
end;
end;

-- DOWNSTREAM

-- A flit of this input leaves a downstream VC between two cycles, at most one per VC.
-- Its credit is used at the output from the next cycle.
ruleset o: out_t; v: ovc_t do
rule "drain"
  br[o].dvc[v].occ > 0 & !br[o].dvc[v].ret & !(STALL_BF & o = 1)
==>
begin
  br[o].dvc[v].occ := br[o].dvc[v].occ - 1;
  br[o].dvc[v].ret := true;
end;
end;

-- The packets of other inputs release their VCs at an output.
ruleset o: out_t do
rule "release"
  exists v: ovc_t do br[o].dvc[v].owner = OWN_OTHER end
==>
begin
  for v: ovc_t do
    if br[o].dvc[v].owner = OWN_OTHER then
      br[o].dvc[v].owner := OWN_NONE;
    end;
  end;
end;
end;

-- PROPERTIES

invariant "input credits conserved"
  up_cred + (up_ret ? 1 : 0) + (la_valid ? 1 : 0) + (fin_valid ? 1 : 0) + buf_len = D;

invariant "read positions inside the VC"
  forall o: out_t do
    br[o].rd <= buf_len & (!on_route(o) -> br[o].rd = 0)
  end;

invariant "output register holds the granted flit"
  forall o: out_t do
    (br[o].st = ST_NONE) = isundefined(br[o].st_ovc)
    & (br[o].st = ST_BUF) = !isundefined(br[o].out_flit.idx)
  end;

invariant "output credits conserved"
  forall o: out_t do
    forall v: ovc_t do
      br[o].dvc[v].cred + (br[o].dvc[v].ret ? 1 : 0) + br[o].dvc[v].occ
        + (br[o].st != ST_NONE & !isundefined(br[o].st_ovc) & br[o].st_ovc = v ? 1 : 0) = D2
    end
  end;

invariant "bypass only for an arriving flit of a cell that does not fork"
  forall o: out_t do
    br[o].st = ST_BYPASS -> fin_valid & o = 0 & (!cell_fork | FORK_BYPASS)
  end;

invariant "one packet per downstream VC"
  forall o: out_t do
    br[o].vc_held -> br[o].dvc[br[o].my_ovc].owner = OWN_MINE
  end;

-- With STALL_BF the sink behind output 1 is left out, so the property asks whether the
-- input VC and output 0 still drain.
liveness "the router drains"
  buf_len = 0 & !fin_valid & !la_valid
  & forall o: out_t do
    o = 1 & STALL_BF
    | !br[o].owed & br[o].st = ST_NONE & forall v: ovc_t do br[o].dvc[v].occ = 0 end
  end;
