// Ejector-side taps of the power detector, played from a schedule keyed by cycle.
module rfi_tap_drv
  import rfi_tb_pkg::*;
(
    input  logic             clk,
    input  int               cycle,
    output logic             pd_valid,
    output logic             pd_vc,
    output logic             pd_first,
    output logic             pd_fmt,
    output logic [FlitW-1:0] pd_data,
    output logic             pd_done,
    output logic             pd_keep,
    output logic             pd_done_vc,
    output logic [      3:0] pd_idx,
    output logic [      2:0] pd_blk,
    output logic             pd_alloc,
    output logic [      3:0] pd_alloc_idx
);

  flit_t flit_at[int];
  done_t done_at[int];
  int alloc_at[int];
  bit slot_used[int];  // write stage busy with any flit, head or payload, live or not
  int n_bench_err = 0;
  bit idle_x = 1'b0;  // unknown values in place of noise while idle

  // SCHEDULE
  function automatic void bench_error(string what);
    n_bench_err++;
    $error("bench schedule: %s", what);
  endfunction

  function automatic void use_slot(int c);
    if (slot_used.exists(c)) bench_error($sformatf("write stage slot %0d taken twice", c));
    slot_used[c] = 1'b1;
  endfunction

  function automatic void put_flit(int c, bit vc, bit first, bit fmt, logic [FlitW-1:0] data);
    use_slot(c);
    flit_at[c] = '{vc: vc, first: first, fmt: fmt, data: data};
  endfunction

  function automatic void put_done(int c, bit vc, bit keep, int idx, int blk);
    if (done_at.exists(c)) bench_error($sformatf("two cell decisions in cycle %0d", c));
    done_at[c] = '{vc: vc, keep: keep, idx: idx, blk: blk};
  endfunction

  function automatic void set_keep(int c, bit keep);
    if (!done_at.exists(c)) bench_error($sformatf("no cell decision in cycle %0d", c));
    else done_at[c].keep = keep;
  endfunction

  function automatic void put_alloc(int c, int idx);
    if (alloc_at.exists(c)) bench_error($sformatf("two allocations in cycle %0d", c));
    alloc_at[c] = idx;
  endfunction

  // Items from cycle c on are dropped, as a reset of the ejector drops them.
  function automatic void drop_from(int c);
    int keys[$];
    foreach (flit_at[k]) if (k >= c) keys.push_back(k);
    foreach (keys[i]) flit_at.delete(keys[i]);
    keys.delete();
    foreach (done_at[k]) if (k >= c) keys.push_back(k);
    foreach (keys[i]) done_at.delete(keys[i]);
    keys.delete();
    foreach (alloc_at[k]) if (k >= c) keys.push_back(k);
    foreach (keys[i]) alloc_at.delete(keys[i]);
  endfunction

  function automatic int last_cycle();
    int last = 0;
    int c;
    if (flit_at.last(c) && c > last) last = c;
    if (done_at.last(c) && c > last) last = c;
    if (alloc_at.last(c) && c > last) last = c;
    return last;
  endfunction

  // DRIVE
  // Data and fields carry noise in idle cycles, which the unit must ignore.
  always @(posedge clk) begin
    int k;
    logic [FlitW-1:0] noise;
    k = cycle + 1;
    for (int w = 0; w < FlitW / 32; w++) noise[32*w+:32] = $urandom;
    if (idle_x) noise = 'x;
    if (flit_at.exists(k)) begin
      pd_valid <= 1'b1;
      pd_vc    <= flit_at[k].vc;
      pd_first <= flit_at[k].first;
      pd_fmt   <= flit_at[k].fmt;
      pd_data  <= flit_at[k].data;
      flit_at.delete(k);
    end else begin
      pd_valid <= 1'b0;
      pd_vc    <= noise[0];
      pd_first <= noise[1];
      pd_fmt   <= noise[2];
      pd_data  <= noise;
    end
    if (done_at.exists(k)) begin
      pd_done    <= 1'b1;
      pd_keep    <= done_at[k].keep;
      pd_done_vc <= done_at[k].vc;
      pd_idx     <= 4'(done_at[k].idx);
      pd_blk     <= 3'(done_at[k].blk);
      done_at.delete(k);
    end else begin
      pd_done    <= 1'b0;
      pd_keep    <= noise[3];
      pd_done_vc <= noise[4];
      pd_idx     <= noise[8+:4];
      pd_blk     <= noise[12+:3];
    end
    if (alloc_at.exists(k)) begin
      pd_alloc     <= 1'b1;
      pd_alloc_idx <= 4'(alloc_at[k]);
      alloc_at.delete(k);
    end else begin
      pd_alloc     <= 1'b0;
      pd_alloc_idx <= noise[16+:4];
    end
    slot_used.delete(k - 1);
  end

endmodule
