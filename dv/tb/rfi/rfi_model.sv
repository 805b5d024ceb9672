// Reference model and scoreboard of the power detector, channel table and decisions.
`include "euf_defs.vh"

module rfi_model
  import rfi_tb_pkg::*;
#(
    parameter int P = 16
) (
    input logic                   clk,
    input logic                   rst_n,
    input int                     cycle,
    input logic                   pd_valid,
    input logic                   pd_vc,
    input logic                   pd_first,
    input logic                   pd_fmt,
    input logic [      FlitW-1:0] pd_data,
    input logic                   pd_done,
    input logic                   pd_keep,
    input logic                   pd_done_vc,
    input logic [            3:0] pd_idx,
    input logic [            2:0] pd_blk,
    input logic                   pd_alloc,
    input logic [            3:0] pd_alloc_idx,
    input logic                   rel_fire,
    input logic [            3:0] rel_idx,
    input logic [            2:0] rel_blk,
    input logic [`EUF_CHAN_W-1:0] rel_chan,
    input logic [          P-1:0] rel_mask,
    input logic                   rel_detect,
    input logic                   dec_valid,
    input logic                   dec_flag,
    input logic [           15:0] dec_gain,
    input logic                   tbl_req_valid,
    input logic                   tbl_req_write,
    input logic                   tbl_req_entry,
    input logic [           31:0] tbl_req_wdata,
    input logic                   tbl_rsp_valid,
    input logic [           31:0] tbl_rsp_rdata,
    input logic                   ev_detected,
    input logic                   ev_forced,
    input logic                   busy
);

  localparam int Depth = 16384 / P;
  localparam int Blocks = 32 / P;
  localparam int ChanShift = log2_int(P) - 1;
  localparam int PdDepth = `EUF_PD_DEPTH;
  localparam int DecDelay = `EUF_DEC_DELAY;
  localparam int RspBound = 256;  // tile-window bound of the specification, section Registers

  typedef struct {
    int cycle;
    longint power;
    bit first;
  } hist_t;

  typedef struct {
    int rel_cycle;
    int due;
    int ncand;
    bit flag[2];
    logic [15:0] gain[2];
    bit detected[2];
    bit forced[2];
    longint power;
    int n;
  } dec_exp_t;

  // STATE
  longint acc[Entries][MaxBlocks];
  hist_t hist[2][$];
  int last_done[2];
  logic [31:0] table_val[int];  // written entries only
  int index;
  bit req_pending;
  int req_cycle;
  bit req_write;
  bit req_entry;
  logic [31:0] req_wdata;
  int req_addr;
  logic [31:0] req_exp;
  dec_exp_t dec_q[$];
  int race_addr;
  int race_rsp;
  int last_flit_cycle;

  // RESULTS AND SCENARIO COUNTS
  int n_pass = 0;
  int n_fail = 0;
  int n_bench_err = 0;
  int n_dec = 0;
  int n_detected = 0;
  int n_forced = 0;
  int n_either = 0;
  int n_race_old = 0;  // release in the cycle of a write request to its entry
  int n_race_new = 0;  // release of a written entry within 4 cycles from the write's response
  int n_race_rsp = 0;  // release in the response cycle of a write to its entry
  int n_rel_with_req = 0;  // release in the cycle of a table request
  int n_adds = 0;
  int n_add_zero_cells = 0;  // kept cells without flits
  int n_drop = 0;  // cells with pd_keep low
  int n_alloc_add = 0;  // clear and add in one cycle
  int n_rel_past = 0;  // releases of a block past the accumulators
  int n_rel_past_add = 0;  // of those, with an add of the same entry decided in the cycle before
  int last_add_cycle = -1000;
  int last_add_idx;
  int n_next_in_tree = 0;  // next cell's flit in the tree at a cell's decision
  int n_rsp = 0;
  int n_busy_checks = 0;
  longint max_acc = 0;

  function automatic void fail(string what);
    n_fail++;
    $error("cycle %0d: %s", cycle, what);
  endfunction

  function automatic void bench_error(string what);
    n_bench_err++;
    n_fail++;
    $error("cycle %0d: bench stimulus: %s", cycle, what);
  endfunction

  function automatic void reset_state();
    for (int i = 0; i < Entries; i++) for (int b = 0; b < MaxBlocks; b++) acc[i][b] = 0;
    hist[0].delete();
    hist[1].delete();
    last_done[0] = -1000;
    last_done[1] = -1000;
    table_val.delete();
    index = 0;
    req_pending = 0;
    dec_q.delete();
    race_addr = -1;
    race_rsp = -1;
    last_flit_cycle = -1000;
  endfunction

  initial reset_state();

  function automatic logic [31:0] entry_value(int addr);
    return table_val.exists(addr) ? table_val[addr] : `EUF_RT_DEFAULT;
  endfunction

  // DECISION OF ONE TABLE VALUE
  function automatic void decide(logic [31:0] value, longint power, int n, bit detect,
                                 output bit flag, output logic [15:0] gain, output bit detected,
                                 output bit forced);
    longint thr = value[`EUF_RT_THR_LSB+:`EUF_RT_THR_W];
    bit force_bit = value[`EUF_RT_FORCE_BIT];
    detected = detect && thr != 0 && n != 0 && power >= (thr * n) << `EUF_RT_THR_SHIFT;
    flag = detected || force_bit;
    forced = force_bit && !detected;
    gain = value[`EUF_RT_GAIN_LSB+:`EUF_RT_GAIN_W];
  endfunction

  // OUTPUT CHECKS
  task automatic check_outputs(int c);
    bit due_now;
    due_now = dec_q.size() > 0 && dec_q[0].due == c;
    if (dec_valid !== 1'b1 && dec_valid !== 1'b0) fail("dec_valid unknown");
    if (due_now) begin
      dec_exp_t e;
      e = dec_q.pop_front();
      if (dec_valid !== 1'b1) begin
        fail($sformatf(
             "no decision %0d cycles after the release in cycle %0d", DecDelay, e.rel_cycle));
      end else begin
        bit hit = 0;
        for (int k = 0; k < e.ncand; k++) begin
          if (dec_flag === e.flag[k] && dec_gain === e.gain[k] && ev_detected === e.detected[k] &&
              ev_forced === e.forced[k])
            hit = 1;
        end
        if (hit) begin
          n_pass++;
          n_dec++;
          if (ev_detected) n_detected++;
          if (ev_forced) n_forced++;
        end else begin
          fail($sformatf(
               "decision of release %0d: flag %b gain %h det %b forced %b, expected flag %b gain %h det %b forced %b%s (power %0d, n %0d)",
               e.rel_cycle,
               dec_flag,
               dec_gain,
               ev_detected,
               ev_forced,
               e.flag[0],
               e.gain[0],
               e.detected[0],
               e.forced[0],
               e.ncand > 1 ? $sformatf(
                   " or flag %b gain %h det %b forced %b",
                   e.flag[1],
                   e.gain[1],
                   e.detected[1],
                   e.forced[1]
               ) : "",
               e.power,
               e.n
               ));
        end
      end
    end else if (dec_valid === 1'b1) begin
      fail("decision without a release two cycles before");
    end
    if (dec_valid !== 1'b1 && (ev_detected !== 1'b0 || ev_forced !== 1'b0)) begin
      fail($sformatf("event bits %b%b without a decision", ev_detected, ev_forced));
    end

    if (tbl_rsp_valid === 1'b1) begin
      if (!req_pending) begin
        fail("table response without a request");
      end else begin
        if (tbl_rsp_rdata !== req_exp) begin
          fail($sformatf(
               "table response to the %s %s of cycle %0d: %h, expected %h",
               req_entry ? "RFI_ENTRY" : "RFI_INDEX",
               req_write ? "write" : "read",
               req_cycle,
               tbl_rsp_rdata,
               req_exp
               ));
        end else begin
          n_pass++;
        end
        if (req_write && req_entry) begin
          table_val[req_addr] = req_wdata;
          race_addr = req_addr;
          race_rsp = c;
        end
        req_pending = 0;
        n_rsp++;
      end
    end else if (tbl_rsp_valid !== 1'b0) begin
      fail("tbl_rsp_valid unknown");
    end
    if (req_pending && c - req_cycle > RspBound) begin
      fail($sformatf(
           "no table response %0d cycles after the request in cycle %0d", RspBound, req_cycle));
      req_pending = 0;
    end

    // Busy must cover a pending request, the tree and pending decisions.
    if ((req_pending && c > req_cycle) || (c - last_flit_cycle >= 1 && c - last_flit_cycle < PdDepth)
        || (dec_q.size() > 0 && c > dec_q[0].rel_cycle && c < dec_q[0].due)) begin
      n_busy_checks++;
      if (busy !== 1'b1) fail("busy low with work in the unit");
    end
  endtask

  // INPUTS
  task automatic take_inputs(int c);
    bit add_now = 0;
    int add_idx;
    int add_blk;
    longint add_power;

    // Release: reads the accumulator before this cycle's updates and the table as it stands.
    if (rel_fire === 1'b1) begin
      dec_exp_t e;
      int addr;
      logic [31:0] cur;
      addr = int'(rel_chan) >> ChanShift;
      if (addr >= Depth) bench_error($sformatf("channel %0d past the table", rel_chan));
      cur = entry_value(addr);
      e.rel_cycle = c;
      e.due = c + DecDelay;
      // A block past the round's accumulators has no power.
      if (rel_blk >= Blocks) begin
        e.power = 0;
        n_rel_past++;
        if (last_add_cycle == c - 1 && last_add_idx == rel_idx) n_rel_past_add++;
      end else begin
        e.power = acc[rel_idx][rel_blk];
      end
      e.n = popcount16(16'(rel_mask));
      decide(cur, e.power, e.n, rel_detect, e.flag[0], e.gain[0], e.detected[0], e.forced[0]);
      e.ncand = 1;
      if (req_pending && req_write && req_entry && req_addr == addr) begin
        decide(req_wdata, e.power, e.n, rel_detect, e.flag[1], e.gain[1], e.detected[1],
               e.forced[1]);
        e.ncand = 2;
        n_either++;
      end else if (race_rsp >= 0 && addr == race_addr && c <= race_rsp + 4) begin
        n_race_new++;
        if (c == race_rsp) n_race_rsp++;
      end
      if (tbl_req_valid === 1'b1) begin
        n_rel_with_req++;
        if (tbl_req_write === 1'b1 && tbl_req_entry === 1'b1 && index == addr) n_race_old++;
      end
      dec_q.push_back(e);
    end else if (rel_fire !== 1'b0) begin
      fail("rel_fire unknown");
    end

    // Cell decision: the cell's flits are those of its VC after the previous cell's tail, up to
    // its own tail, which entered the tree PdDepth cycles before.
    if (pd_done === 1'b1) begin
      int v = pd_done_vc;
      int lo = last_done[v] - PdDepth;
      int hi = c - PdDepth;
      longint sum = 0;
      int nflits = 0;
      while (hist[v].size() > 0 && hist[v][0].cycle <= hi) begin
        hist_t h;
        h = hist[v].pop_front();
        if (h.cycle <= lo) bench_error("flit before the previous tail");
        if (h.first != (nflits == 0))
          bench_error($sformatf("pd_first wrong on flit of cycle %0d", h.cycle));
        sum += h.power;
        nflits++;
      end
      if (hist[v].size() > 0) n_next_in_tree++;
      last_done[v] = c;
      if (pd_keep === 1'b1) begin
        // A release up to the decision cycle makes the cell late, as the ejector rules it.
        if (rel_fire === 1'b1 && rel_idx == pd_idx && rel_blk == pd_blk)
          bench_error("kept cell decided in the release cycle of its block");
        if (pd_blk >= Blocks) bench_error($sformatf("kept cell of block %0d", pd_blk));
        add_now   = 1;
        add_idx   = pd_idx;
        add_blk   = pd_blk;
        add_power = sum;
        if (nflits == 0) n_add_zero_cells++;
      end else begin
        n_drop++;
      end
    end

    if (pd_alloc === 1'b1) begin
      if (add_now && add_idx == pd_alloc_idx) bench_error("clear and add on one entry");
      if (add_now) n_alloc_add++;
      for (int b = 0; b < MaxBlocks; b++) acc[pd_alloc_idx][b] = 0;
    end
    if (add_now) begin
      last_add_cycle = c;
      last_add_idx   = add_idx;
      acc[add_idx][add_blk] += add_power;
      if (acc[add_idx][add_blk] > max_acc) max_acc = acc[add_idx][add_blk];
      n_adds++;
    end

    if (pd_valid === 1'b1) begin
      hist[pd_vc].push_back('{cycle: c, power: flit_power(pd_data, pd_fmt), first: pd_first});
      last_flit_cycle = c;
    end

    if (tbl_req_valid === 1'b1) begin
      if (req_pending) bench_error("table request before the previous response");
      req_pending = 1;
      req_cycle = c;
      req_write = tbl_req_write;
      req_entry = tbl_req_entry;
      req_wdata = tbl_req_wdata;
      req_addr = index;
      if (req_entry) begin
        req_exp = req_write ? 32'h0 : entry_value(index);
        index   = (index + 1) % Depth;
      end else begin
        req_exp = req_write ? 32'h0 : 32'(index);
        if (req_write) index = int'(tbl_req_wdata) & (Depth - 1);
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_state();
    end else begin
      check_outputs(cycle);
      take_inputs(cycle);
    end
  end

endmodule
