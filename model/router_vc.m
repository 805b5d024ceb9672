-- One VN0 input VC of the router, cycle by cycle, with lookahead bypass and credits.

const
  NF: 5;           -- flits per cell, head and four payload flits
  D: 6;            -- input VC depth, one whole cell
  D2: 6;           -- downstream VC depth, one whole cell

  -- Bypass rule switch. false is the rule of the router. true drops the conditions on
  -- the flit's own VC (empty, not being written, cell not already buffered), which is
  -- the rule that swapped payload flits.
  WEAK_BYPASS: false;

type
  idx_t: 0..NF-1;
  cell_t: 0..1;
  buf_i: 0..D-1;
  st_t: enum { ST_NONE, ST_BUF, ST_BYPASS, ST_OTHER };
  other_t: enum { OT_NONE, OT_BUF, OT_LA };  -- what another input requests of the output

  flit_t: record
    cell: cell_t;
    idx: idx_t;
    ready: boolean;      -- written in an earlier cycle, may request the output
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
  st: st_t;              -- switch traversal granted for the next cycle
  br_cell: cell_t;       -- buffered flit read for that traversal
  br_idx: idx_t;

  -- output and downstream VC
  out_cred: 0..D2;
  out_ret: boolean;
  dn_occ: 0..D2;
  dn_cell: cell_t;       -- next flit the downstream expects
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
  st := ST_NONE;
  undefine br_cell;
  undefine br_idx;
  out_cred := D2;
  out_ret := false;
  dn_occ := 0;
  dn_cell := 0;
  dn_idx := 0;
end;

procedure deliver(c: cell_t; i: idx_t);
begin
  assert c = dn_cell & i = dn_idx "flit lost, duplicated or out of order";
  assert out_cred > 0 "flit sent without a downstream credit";
  out_cred := out_cred - 1;
  dn_occ := dn_occ + 1;
  if i = NF - 1 then
    dn_idx := 0;
    dn_cell := 1 - dn_cell;
    vc_held := false;
  else
    dn_idx := i + 1;
  end;
end;

-- One clock cycle. The ruleset picks the inputs of the cycle: upstream sends a lookahead,
-- another input requests the same output with a buffered flit or a lookahead, which of two
-- requests of one class wins, and the downstream drains a flit.
ruleset send: boolean; other: other_t; mine_wins: boolean; drain: boolean do
rule "cycle"
  !(mine_wins & other = OT_NONE)
==>
var
  bypass_now: boolean;
  writing: boolean;
  req_buf: boolean;
  can_la: boolean;
  next_st: st_t;
  bypass_next: boolean;
begin
  -- credit returned last cycle reaches upstream
  if up_ret then
    up_cred := up_cred + 1;
    up_ret := false;
  end;

  -- ST of the grant made last cycle. The buffer entry was freed at the grant, so its credit
  -- is on the wire now. A bypassing flit frees its credit as it crosses, for the next cycle.
  bypass_now := st = ST_BYPASS;
  if st = ST_BUF then
    deliver(br_cell, br_idx);
    undefine br_cell;
    undefine br_idx;
  elsif st = ST_BYPASS then
    assert fin_valid "bypass granted with no flit arriving";
    deliver(fin_cell, fin_idx);
    assert !up_ret "two credits in one cycle";
    up_ret := true;
  end;

  -- BW and SA-I of an arriving flit that did not bypass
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

  -- SA-O and VA for the next cycle. Buffered requests beat lookaheads. A head needs a free
  -- downstream VC with all credits home, a buffered payload flit one credit and a payload
  -- lookahead two.
  req_buf := false;
  if buf_len > 0 then
    if buf[0].ready & out_cred > 0 then
      if buf[0].idx = 0 then
        req_buf := !vc_held & out_cred = D2;
      else
        req_buf := vc_held;
      end;
    end;
  end;
  can_la := false;
  if la_valid then
    if la_idx = 0 then
      can_la := !vc_held & out_cred = D2;
    else
      can_la := vc_held & out_cred > 1;
    end;
    if !WEAK_BYPASS then
      can_la := can_la & buf_len = 0 & !writing & !cell_in_buf;
    end;
  end;
  next_st := ST_NONE;
  if req_buf & (other != OT_BUF | mine_wins) then
    next_st := ST_BUF;
    if buf[0].idx = 0 then vc_held := true; end;
    br_cell := buf[0].cell;
    br_idx := buf[0].idx;
    for i: buf_i do
      if i + 1 < buf_len then
        buf[i] := buf[i + 1];
      end;
    end;
    buf_len := buf_len - 1;
    undefine buf[buf_len];
    assert !up_ret "two credits in one cycle";
    up_ret := true;
  elsif other = OT_BUF then
    next_st := ST_OTHER;
  elsif can_la & (other = OT_NONE | mine_wins) then
    next_st := ST_BYPASS;
    if la_idx = 0 then vc_held := true; end;
  elsif other = OT_LA then
    next_st := ST_OTHER;
  end;
  st := next_st;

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

  -- downstream: credit return of last cycle, then maybe drain
  if out_ret then
    out_cred := out_cred + 1;
    out_ret := false;
  end;
  if drain & dn_occ > 0 then
    dn_occ := dn_occ - 1;
    out_ret := true;
  end;
end;
end;

invariant "input credits conserved"
  up_cred + (up_ret ? 1 : 0) + (la_valid ? 1 : 0) + (fin_valid ? 1 : 0) + buf_len = D;

invariant "buffer read register holds the granted flit"
  (st = ST_BUF) = !isundefined(br_cell);

invariant "output credits conserved"
  out_cred + (out_ret ? 1 : 0) + dn_occ = D2;

invariant "bypass only for an arriving flit"
  st = ST_BYPASS -> fin_valid;

liveness "the router drains"
  buf_len = 0 & !fin_valid & !la_valid & st = ST_NONE & dn_occ = 0;
