// Functional coverage of the beamformer port: slots, drops, forks, stalls and block kinds.
module euf_cov_bf #(
    parameter int P = 16
) (
    input logic         clk,
    input logic         rst_n,
    input logic         rnd_start,
    input logic         slot,
    input logic         drop,
    input logic [P-1:0] fork_pulse,
    input logic         hop,
    input logic         bypass,
    input logic [127:0] tdata,
    input logic         tvalid,
    input logic         tready,
    input logic         tlast,
    input logic [P-1:0] xeng_tready
);

  localparam int LongStall = 1000;
  localparam int RoundCycles = 128;
  localparam int TagRounds = 256;  // rounds before the 8-bit round tag repeats

  // BINS
  // Fixed bins first, then one fork bin per tile.
  localparam int BinSlot = 0;
  localparam int BinDrop = 1;
  localparam int BinBackToBack = 2;  // decisions at two consecutive round starts
  localparam int BinDropInStall = 3;
  localparam int BinSlotAfterDrop = 4;
  localparam int BinStallLong = 5;
  localparam int BinStallWrap = 6;  // one stall longer than the round tag's wrap
  localparam int BinXengReady = 7;  // X-engines ready over a whole long stall
  localparam int BinBypassed = 8;
  localparam int BinBuffered = 9;
  localparam int BinFmt88 = 10;
  localparam int BinFmt44 = 11;
  localparam int BinScode0 = 12;  // 13 and 14 follow
  localparam int BinEcode0 = 15;  // 16 follows
  localparam int BinMaskFull = 17;
  localparam int BinMaskPartial = 18;
  localparam int BinFork0 = 19;
  localparam int Bins = BinFork0 + P;

  longint hits[Bins];
  int     sample_bin;

  covergroup cg_bf;
    cp_bin: coverpoint sample_bin {bins bin[] = {[0 : Bins - 1]};}
  endgroup

  cg_bf cover_bf = new();

  function automatic void hit(int bin);
    hits[bin]++;
    sample_bin = bin;
    cover_bf.sample();
  endfunction

  function automatic string bin_name(int bin);
    case (bin)
      BinSlot: return "slot";
      BinDrop: return "drop";
      BinBackToBack: return "decisions_back_to_back";
      BinDropInStall: return "drop_in_stall";
      BinSlotAfterDrop: return "slot_after_drop";
      BinStallLong: return "stall_long";
      BinStallWrap: return "stall_past_tag_wrap";
      BinXengReady: return "xeng_ready_in_long_stall";
      BinBypassed: return "output_bypassed";
      BinBuffered: return "output_buffered";
      BinFmt88: return "block_fmt88";
      BinFmt44: return "block_fmt44";
      BinScode0, BinScode0 + 1, BinScode0 + 2: return $sformatf("block_scode%0d", bin - BinScode0);
      BinEcode0, BinEcode0 + 1: return $sformatf("block_ecode%0d", bin - BinEcode0);
      BinMaskFull: return "block_mask_full";
      BinMaskPartial: return "block_mask_partial";
      default: return $sformatf("fork_tile%0d", bin - BinFork0);
    endcase
  endfunction

  // STATE
  bit     in_block;
  bit     last_decision;  // the previous round start carried a decision
  bit     last_was_drop;
  bit     seen_decision;
  longint stall_run;
  bit     xeng_ready_all;

  initial begin
    foreach (hits[b]) hits[b] = 0;
    in_block = 1'b0;
    last_decision = 1'b0;
    last_was_drop = 1'b0;
    seen_decision = 1'b0;
    stall_run = 0;
    xeng_ready_all = 1'b1;
  end

  function automatic void stall_ended();
    if (stall_run >= LongStall) begin
      hit(BinStallLong);
      if (xeng_ready_all) hit(BinXengReady);
    end
    if (stall_run >= TagRounds * RoundCycles) hit(BinStallWrap);
  endfunction

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      in_block <= 1'b0;
      last_decision <= 1'b0;
      seen_decision <= 1'b0;
      stall_run <= 0;
      xeng_ready_all <= 1'b1;
    end else begin
      // ROUND DECISIONS
      if (rnd_start === 1'b1) begin
        if (slot === 1'b1 || drop === 1'b1) begin
          if (last_decision) hit(BinBackToBack);
          if (slot === 1'b1) hit(BinSlot);
          if (drop === 1'b1) hit(BinDrop);
          if (drop === 1'b1 && tvalid === 1'b1 && tready !== 1'b1) hit(BinDropInStall);
          if (slot === 1'b1 && seen_decision && last_was_drop) hit(BinSlotAfterDrop);
          last_was_drop <= (drop === 1'b1);
          seen_decision <= 1'b1;
        end
        last_decision <= (slot === 1'b1 || drop === 1'b1);
      end

      // FORKS AND THE BEAMFORMER OUTPUT
      for (int t = 0; t < P; t++) if (fork_pulse[t] === 1'b1) hit(BinFork0 + t);
      if (hop === 1'b1) hit((bypass === 1'b1) ? BinBypassed : BinBuffered);

      // STALLS
      if (tvalid === 1'b1 && tready !== 1'b1) begin
        stall_run <= stall_run + 1;
        if (xeng_tready !== {P{1'b1}}) xeng_ready_all <= 1'b0;
      end else begin
        if (stall_run != 0) stall_ended();
        stall_run <= 0;
        xeng_ready_all <= 1'b1;
      end

      // BLOCKS
      if (tvalid === 1'b1 && tready === 1'b1) begin
        if (!in_block) begin
          int sources;
          sources = P >> tdata[98:97];
          hit(tdata[96] ? BinFmt44 : BinFmt88);
          if (tdata[98:97] < 3) hit(BinScode0 + int'(tdata[98:97]));
          hit(BinEcode0 + int'(tdata[99]));
          hit((tdata[95:80] == 16'((32'h1 << sources) - 1)) ? BinMaskFull : BinMaskPartial);
        end
        in_block <= !tlast;
      end
    end
  end

  final begin
    for (int b = 0; b < Bins; b++) $display("cover top_bf %s hits %0d", bin_name(b), hits[b]);
  end

endmodule
