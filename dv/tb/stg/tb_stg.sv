// Unit testbench for the ingress adapter and the skew buffer.
`include "euf_defs.vh"

module tb_stg #(
    parameter int STG_BYTES = 65536
);

  // PARAMETERS
  localparam int P = 16;
  localparam int TILE = 5;
  localparam int SLOTS = STG_BYTES / 2048;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int CBLK = 2;  // 1,024 channels
  localparam int GROUPS = CBLK * 32;
  localparam int CHANNELS = CBLK * 512;
  localparam logic [63:0] T = 64'd4;  // spectra per frame at 8+8
  localparam int LTO = 20000;
  localparam int LTO_SHORT = 300;
  localparam int RD_LAT = `EUF_STG_RD_LAT;
  localparam int WATCHDOG = 1_500_000;
  localparam logic [63:0] START_TS = 64'h0000_0000_0001_0000;
  localparam logic [31:0] SYNC = `EUF_IH_SYNC;
  localparam int SOAK_SEED = 32'h50AC;
  localparam int GATE_SEED = 32'h6A7E;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT SIGNALS
  logic [127:0] s_axis_tdata = '0;
  logic s_axis_tvalid = 1'b0;
  logic s_axis_tlast = 1'b0;
  wire s_axis_tready;

  logic [`EUF_CFG_W-1:0] act_cfg;
  logic [`EUF_CFG_W-1:0] pend_cfg;
  logic [`EUF_CFG_W-1:0] cfg_shadow;
  logic pend_armed;
  logic cfg_activate;
  logic halted = 1'b0;  // the fabric is halted, so an activation loads the pointer
  logic [63:0] ptr_ts;
  logic [8:0] ptr_group;
  logic rnd_start;
  logic rnd_end;
  logic [63:0] rnd_ts;
  logic [8:0] rnd_group;
  logic [`EUF_MOVE_W-1:0] ptr_move;
  wire [`EUF_STG_SLOTS-1:0] rnd_group_sel;

  logic rd_req;
  logic [8:0] rd_group;
  logic [63:0] rd_ts;
  logic [3:0] rd_cell;
  wire rsp_valid;
  wire rsp_hit;
  wire rsp_last;
  wire [511:0] rsp_data;

  wire ing_wr_valid;
  wire [511:0] ing_wr_data;
  wire [8:0] ing_wr_group;
  wire [15:0] ing_wr_tag;
  wire [3:0] ing_wr_cell;
  wire ing_wr_word;
  wire ing_wr_abort;
  wire ing_wr_late;
  wire ing_nx_valid;
  wire [8:0] ing_nx_group;
  wire ing_up;
  wire ing_behind;
  wire ing_same;
  wire [8:0] ing_group;
  wire ing_start_passed;
  wire ing_start_far;
  wire ev_gap;
  wire ev_dup;
  wire ev_hdr_err;
  wire ev_len_err;
  wire ev_link_down;
  wire stg_have;
  wire stg_wait;
  wire stg_near;
  wire stg_past;
  wire stg_force;
  wire ev_late;
  wire ev_overflow;
  wire stg_flush;
  wire busy;

  // DUT
  euf_ing #(
      .P   (P),
      .TILE(TILE)
  ) u_ing (
      .clk             (clk),
      .clk_port        (clk),
      .rst_n           (rst_n),
      .s_axis_tdata    (s_axis_tdata),
      .s_axis_tvalid   (s_axis_tvalid),
      .s_axis_tready   (s_axis_tready),
      .s_axis_tlast    (s_axis_tlast),
      .act_cfg         (act_cfg),
      .pend_cfg        (pend_cfg),
      .cfg_shadow      (cfg_shadow),
      .pend_armed      (pend_armed),
      .cfg_activate    (cfg_activate),
      .stg_flush       (stg_flush),
      .ptr_ts          (ptr_ts),
      .ptr_group       (ptr_group),
      .ing_wr_valid    (ing_wr_valid),
      .ing_wr_data     (ing_wr_data),
      .ing_wr_group    (ing_wr_group),
      .ing_wr_tag      (ing_wr_tag),
      .ing_wr_cell     (ing_wr_cell),
      .ing_wr_word     (ing_wr_word),
      .ing_wr_abort    (ing_wr_abort),
      .ing_wr_late     (ing_wr_late),
      .ing_nx_valid    (ing_nx_valid),
      .ing_nx_group    (ing_nx_group),
      .ing_up          (ing_up),
      .ing_behind      (ing_behind),
      .ing_same        (ing_same),
      .ing_group       (ing_group),
      .ing_start_passed(ing_start_passed),
      .ing_start_far   (ing_start_far),
      .ev_gap          (ev_gap),
      .ev_dup          (ev_dup),
      .ev_hdr_err      (ev_hdr_err),
      .ev_len_err      (ev_len_err),
      .ev_link_down    (ev_link_down)
  );

  // STAGING CLOCK
  // The staging runs behind a clock gate, as in the tile. With gate_free low its clock runs on
  // the tile's wake lines of the staging alone, and wake_pulse stands for the commit window.
  // With gate_random set the gate also opens at random, once in gate_odds cycles (never for
  // zero), in place of gate_free, so the clock is closed at random in cycles without a wake.
  bit gate_free = 1'b1;
  bit wake_pulse = 1'b0;
  bit gate_random = 1'b0;
  int gate_odds = 2;
  bit random_open = 1'b0;
  wire clk_stg;
  wire stg_wake = busy || ing_wr_valid || ing_nx_valid || ing_wr_abort || ing_wr_late || ev_late
      || ev_overflow || rd_req;
  wire stg_en = !rst_n || stg_wake || wake_pulse
      || (gate_random ? random_open : gate_free);

  always @(negedge clk) begin
    random_open <= (gate_odds > 0) && ($urandom_range(gate_odds - 1) == 0);
  end

  euf_cg u_cg_stg (
      .clk    (clk),
      .en     (stg_en),
      .test_en(1'b0),
      .gclk   (clk_stg)
  );

  euf_stg #(
      .P        (P),
      .TILE     (TILE),
      .STG_BYTES(STG_BYTES)
  ) u_stg (
      .clk          (clk_stg),
      .rst_n        (rst_n),
      .ing_wr_valid (ing_wr_valid),
      .ing_wr_data  (ing_wr_data),
      .ing_wr_group (ing_wr_group),
      .ing_wr_tag   (ing_wr_tag),
      .ing_wr_cell  (ing_wr_cell),
      .ing_wr_word  (ing_wr_word),
      .ing_wr_abort (ing_wr_abort),
      .ing_wr_late  (ing_wr_late),
      .ing_nx_valid (ing_nx_valid),
      .ing_nx_group (ing_nx_group),
      .ing_up       (ing_up),
      .ing_behind   (ing_behind),
      .ing_same     (ing_same),
      .ing_group    (ing_group),
      .act_cfg      (act_cfg),
      .pend_cfg     (pend_cfg),
      .pend_armed   (pend_armed),
      .cfg_activate (cfg_activate),
      .halted       (halted),
      .vec_halt     (1'b0),
      .ptr_ts       (ptr_ts),
      .ptr_group    (ptr_group),
      .ptr_move     (ptr_move),
      .rnd_start    (rnd_start),
      .rnd_end      (rnd_end),
      .rnd_ts       (rnd_ts),
      .rnd_group    (rnd_group),
      .rnd_group_sel(rnd_group_sel),
      .stg_rd_req   (rd_req),
      .stg_rd_group (rd_group),
      .stg_rd_ts    (rd_ts),
      .stg_rd_cell  (rd_cell),
      .stg_rsp_valid(rsp_valid),
      .stg_rsp_hit  (rsp_hit),
      .stg_rsp_last (rsp_last),
      .stg_rsp_data (rsp_data),
      .stg_have     (stg_have),
      .stg_wait     (stg_wait),
      .stg_near     (stg_near),
      .stg_past     (stg_past),
      .stg_force    (stg_force),
      .ev_late      (ev_late),
      .ev_overflow  (ev_overflow),
      .stg_flush    (stg_flush),
      .busy         (busy)
  );

  // SLOT TABLE TAPS
  wire [SLOT_W-1:0] stg_scrub = u_stg.u_slots.scrub_reg;
  wire [SLOT_W-1:0] stg_scrub_age = u_stg.u_slots.scrub_age_slot_reg;
  wire stg_scrub_hit = u_stg.u_slots.scrub_hit;
  wire [SLOTS-1:0] stg_start_sel = u_stg.u_slots.start_sel;
  wire [1:0] slot0_state = u_stg.u_slots.slot_state_reg[0];
  wire [15:0] slot0_tag = u_stg.u_slots.slot_tag_reg[0];
  wire [8-SLOT_W:0] slot0_ghi = u_stg.u_slots.slot_ghi_reg[0];

  // WAIT FOR THE FIRST CELL
  // The staging waits for an announced first cell only while the ingress is inside that group,
  // or in the cycle in which its abort reaches the staging.
  int last_reads = 0;

  a_wait_group :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_stg.v_live_reg |-> (u_ing.frame_state_reg == 2'd2) || u_ing.abort_reg);

  always @(posedge clk) begin
    if (rst_n && u_stg.u_stg_chk.last_read && u_stg.rq_hit) last_reads++;
  end

  // Edges from the last abort on slot 0 to the next lookup of slot 0.
  longint abort_cycle = -1;
  longint abort_gap = -1;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_stg.w_abort && (u_stg.wr_slot_reg == '0)) abort_cycle = cycle;
      if (ing_nx_valid && (u_stg.nx_slot == '0) && (abort_cycle >= 0) && (abort_gap < 0)) begin
        abort_gap = cycle - abort_cycle;
      end
    end
  end

  // First cells and the scrubber position they meet, and takes on the scrubber's free edge.
  int first_scrub = -1;
  int n_take_on_free = 0;
  bit free_take_next = 1'b0;
  logic [1:0] free_take_state;  // slot state after a take on the free edge

  always @(posedge clk) begin
    if (free_take_next) free_take_state = u_stg.u_slots.slot_state_reg[u_stg.wr_slot_reg];
    free_take_next = 1'b0;
    if (rst_n && u_stg.w_first) begin
      first_scrub = int'(stg_scrub);
      if (u_stg.w_take && stg_scrub_hit && (stg_scrub_age == u_stg.w_slot)) begin
        n_take_on_free++;
        free_take_next = 1'b1;
      end
    end
  end

  // RESULTS
  int passed = 0;
  int failed = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("FAIL at cycle %0d: %s", cycle, what);
    end
  endtask

  // CONFIGURATION WORDS
  function automatic logic [`EUF_CFG_W-1:0] make_cfg(input bit run, input logic [1:0] src,
                                                     input logic [63:0] start_ts);
    logic [`EUF_CFG_W-1:0] cfg;
    cfg = '0;
    cfg[`EUF_CFG_RUN_BIT] = run;
    cfg[`EUF_CFG_FMT_BIT] = `EUF_FMT_8B;
    cfg[`EUF_CFG_SRC_LSB+:2] = src;
    cfg[`EUF_CFG_EGR_BIT] = `EUF_EGR_FULL;
    cfg[`EUF_CFG_CBLK_LSB+:5] = 5'(CBLK);
    cfg[`EUF_CFG_DRAIN_LSB+:16] = `EUF_DRAIN_RST;
    cfg[`EUF_CFG_LTO_LSB+:16] = 16'(LTO);
    cfg[`EUF_CFG_STS_LSB+:64] = start_ts;
    return cfg;
  endfunction

  // BEAT CONTENT
  // Every beat carries its port, timestamp, channel and beat index in a mixed pattern, so a cell
  // read back from the wrong group, channel, time or position never matches.
  function automatic logic [127:0] beat_value(input logic [63:0] ts, input int chan, input int b);
    logic [31:0] mix;
    mix = ts[31:0] * 32'h9E37_79B1 ^ (chan * 32'h85EB_CA6B) ^ (b * 32'hC2B2_AE35);
    return {ts[47:0], chan[15:0], b[7:0], TILE[7:0], mix, ~ts[15:0]};
  endfunction

  function automatic logic [511:0] word_value(input logic [63:0] ts, input int chan, input int w);
    logic [511:0] word;
    for (int k = 0; k < 4; k++) word[128*k+:128] = beat_value(ts, chan, 4 * w + k);
    return word;
  endfunction

  function automatic logic [127:0] header_value(input logic [63:0] ts, input int port,
                                                input int cblk);
    logic [127:0] h;
    h = '0;
    h[`EUF_IH_TS_LSB+:64] = ts;
    h[`EUF_IH_PORT_LSB+:4] = port[3:0];
    h[`EUF_IH_FMT_BIT] = `EUF_FMT_8B;
    h[`EUF_IH_CBLK_LSB+:5] = cblk[4:0];
    h[`EUF_IH_SYNC_LSB+:32] = SYNC;
    return h;
  endfunction

  // F-ENGINE DRIVER
  // Sends 16 valid beats in every 17 cycles and holds a beat while tready is low.
  int pace_count = 0;
  longint data_beats_sent = 0;

  task automatic put_beat(input logic [127:0] data, input bit last);
    bit taken;
    @(negedge clk);
    if (pace_count == 16) begin
      @(negedge clk);
      pace_count = 0;
    end
    s_axis_tdata  = data;
    s_axis_tlast  = last;
    s_axis_tvalid = 1'b1;
    forever begin
      taken = s_axis_tready;
      @(posedge clk);
      if (taken) break;
      @(negedge clk);
    end
    s_axis_tvalid <= 1'b0;
    s_axis_tlast  <= 1'b0;
    pace_count++;
  endtask

  task automatic idle_cycles(input int n);
    repeat (n) @(negedge clk);
    pace_count = 0;
  endtask

  // Frame options: data_beats < 0 sends the full frame, extra adds beats past its end,
  // no_last drops tlast, and header overrides the header beat when nonzero.
  task automatic send_frame(input logic [63:0] ts, input int data_beats = -1, input int extra = 0,
                            input bit no_last = 1'b0, input logic [127:0] header = '0);
    int total;
    total = (data_beats < 0) ? CHANNELS * 8 : data_beats;
    put_beat((header != '0) ? header : header_value(ts, TILE, CBLK),
             (total + extra == 0) && !no_last);
    for (int i = 0; i < total + extra; i++) begin
      put_beat(beat_value(ts, i / 8, i % 8), (i == total + extra - 1) && !no_last);
      data_beats_sent++;
    end
  endtask

  // Short frame carrying only a header and one beat, for frames that are dropped at the header.
  task automatic send_stub(input logic [63:0] ts, input logic [127:0] header = '0);
    put_beat((header != '0) ? header : header_value(ts, TILE, CBLK), 1'b0);
    put_beat(beat_value(ts, 0, 0), 1'b1);
  endtask

  // MODE MODEL
  // A scripted stand-in for the slot timer, pointer and round logic. In auto mode it applies
  // the barrier rule to this port's bits and to a virtual second source.
  logic [2:0] phase;
  bit auto_mode = 1'b0;
  bit other_have = 1'b0;  // virtual source holds every group
  bit other_wait = 1'b0;  // virtual source waits for every group
  bit obey_force = 1'b1;
  logic [15:0] read_skip = '0;  // slots of the next round that issue no read
  logic [15:0] round_skip = '0;

  bit run = 1'b0;
  int kslot = 0;
  int next_read = 0;
  int read_slot = 0;
  bit start_req = 1'b0;  // manual round start at the next window
  bit seen_have, seen_wait, seen_near, seen_past, seen_force;
  int skips = 0;

  // The mode unit also reports the pointer's move at the last edge and the round's slot
  // one-hot, both on the free clock. Here they are taken from the bench's own pointer and
  // round group. A move by any other amount than the mode unit makes reports no move.
  logic [63:0] move_ts_prev;
  logic [8:0] move_group_prev;

  always @(posedge clk) begin
    move_ts_prev <= ptr_ts;
    move_group_prev <= ptr_group;
  end

  always_comb begin
    if ((ptr_ts == move_ts_prev) && (ptr_group == move_group_prev + 1'b1)) begin
      ptr_move = `EUF_MOVE_GROUP;
    end else if ((ptr_group == '0) && (ptr_ts == move_ts_prev + 64'd4)) begin
      ptr_move = `EUF_MOVE_T4;
    end else if ((ptr_group == '0) && (ptr_ts == move_ts_prev + 64'd8)) begin
      ptr_move = `EUF_MOVE_T8;
    end else begin
      ptr_move = `EUF_MOVE_STAY;
    end
  end

  assign rnd_group_sel = `EUF_STG_SLOTS'(1) << rnd_group[`EUF_STG_SLOT_W-1:0];

  // Round records, by round index.
  int rounds = 0;
  logic [63:0] round_ts[int];
  int round_group[int];
  logic [15:0] round_hits[int];
  logic [15:0] round_reads[int];

  // VIEW BYPASS HOOKS
  // A hook acts at the edge after which the ingress announces group hook_group, so that its
  // update reaches the staging in the cycle of the slot lookup.
  typedef enum int {
    HOOK_NONE,
    HOOK_START_READ,  // round start for the pointer's group, with its first read
    HOOK_END,         // round end of the open release
    HOOK_FLUSH,       // activation that loads the pointer 2**16 timestamps ahead
    HOOK_BEAT_FLUSH,  // the same load, timed to a data beat
    HOOK_BEAT_LOAD,   // activation that loads the pending START_TS, timed to a data beat
    HOOK_BEAT_STEP,   // pointer step to the next group, timed to a data beat
    HOOK_BEAT_JUMP,   // pointer jump to group 0 of the next frame, timed to a data beat
    HOOK_PHASE_LOAD,  // activation that loads the pending START_TS, in a phase 0 cycle
    HOOK_BEAT_ROUND   // round start round_lead edges after a data beat, with the read train
  } hook_t;
  hook_t hook_kind = HOOK_NONE;
  int round_lead = 0;  // edges from a round hook to the edge that raises rnd_start
  longint round_at = -1;
  longint train_at = -1;
  int train_next = -1;  // next read of the train, or -1 when none runs
  int hook_group = 0;
  longint hook_cycle = -1;  // cycle whose closing edge a beat hook acted on
  bit hold_end = 1'b0;  // the round end waits for a hook
  bit activate_pulse = 1'b0;  // the hook raised cfg_activate for one cycle
  wire announce_next = u_ing.group_first && u_ing.keep_beat && (int'(u_ing.group) == hook_group);

  // A beat hook acts at the edge after which beat hook_beat of channel hook_chan of frame
  // hook_ts sits in the ingress stage named by hook_stage: 0 is the first precheck stage, so the
  // beat is judged in the cycle of the load, and 1 is the decode stage, so a first cell's last
  // beat there puts its first word at the staging in the cycle of the load.
  logic [63:0] hook_ts;
  int hook_chan = 0;
  int hook_beat = 0;
  int hook_stage = 0;
  wire hook_at_a = u_ing.a_valid_reg && (u_ing.a_data_reg[127:80] == hook_ts[47:0])
      && (int'(u_ing.a_data_reg[79:64]) == hook_chan) && (int'(u_ing.a_data_reg[63:56]) == hook_beat);
  wire hook_at_h = u_ing.data_beat && (u_ing.pos_ts_reg == hook_ts)
      && (int'(u_ing.chan_reg) == hook_chan) && (int'(u_ing.beat_reg) == hook_beat);
  wire beat_hook = (hook_stage == 0) ? hook_at_a : hook_at_h;

  // Round start for the group at the pointer in the cycle in which the scrubber is at step
  // scrub_step (0 read, 1 age, 2 free) of slot 0, or -1 for none.
  int scrub_step = -1;

  function automatic int group_index(input logic [63:0] ts, input int g);
    return int'((ts - START_TS) / T) * GROUPS + g;
  endfunction

  task automatic advance_ptr();
    if (int'(ptr_group) == GROUPS - 1) begin
      ptr_group <= '0;
      ptr_ts <= ptr_ts + T;
    end else begin
      ptr_group <= ptr_group + 1'b1;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      phase <= '0;
      run <= 1'b0;
      kslot <= 0;
      rnd_start <= 1'b0;
      rnd_end <= 1'b0;
      rd_req <= 1'b0;
      cfg_activate <= 1'b0;
    end else begin
      phase <= phase + 1'b1;
      rnd_start <= 1'b0;
      rnd_end <= 1'b0;
      rd_req <= 1'b0;

      if (phase == 3'd0) begin
        seen_have  <= stg_have;
        seen_wait  <= stg_wait;
        seen_near  <= stg_near;
        seen_past  <= stg_past;
        seen_force <= stg_force;
      end

      // Reads go out in phase 1 of each slot of a round. Skipped slots push reads past the end
      // of the round, and no new round starts until all 16 are made.
      if ((rounds > 0) && (phase == 3'd1) && !((read_slot < 16) && round_skip[read_slot])
          && (next_read < 16) && (train_next < 0)) begin
        rd_req <= 1'b1;
        rd_group <= rnd_group;
        rd_ts <= rnd_ts;
        rd_cell <= 4'((TILE + next_read) % 16);
        round_reads[rounds-1][(TILE+next_read)%16] = 1'b1;
        next_read <= next_read + 1;
      end

      if (run && (phase == 3'd6) && (kslot == 15) && !hold_end) begin
        rnd_end <= 1'b1;
      end

      if (activate_pulse) begin
        cfg_activate <= 1'b0;
        activate_pulse = 1'b0;
      end

      if ((hook_kind inside {HOOK_START_READ, HOOK_END, HOOK_FLUSH}) && announce_next) begin
        case (hook_kind)
          HOOK_START_READ: begin
            begin_round();
            rd_req <= 1'b1;
            rd_group <= ptr_group;
            rd_ts <= ptr_ts;
            rd_cell <= 4'(TILE % 16);
            round_reads[rounds-1][TILE%16] = 1'b1;
            next_read <= 1;
          end
          HOOK_END: rnd_end <= 1'b1;
          HOOK_FLUSH: begin
            ptr_ts <= pend_cfg[`EUF_CFG_STS_LSB+:64];
            cfg_activate <= 1'b1;
            activate_pulse = 1'b1;
          end
          default:  ;
        endcase
        hook_kind = HOOK_NONE;
      end

      if ((scrub_step >= 0) && (int'(stg_scrub) == (scrub_step + SLOTS - 1) % SLOTS)) begin
        begin_round();
        scrub_step = -1;
      end

      if (((hook_kind == HOOK_BEAT_FLUSH) || (hook_kind == HOOK_BEAT_LOAD)) && beat_hook) begin
        ptr_ts <= pend_cfg[`EUF_CFG_STS_LSB+:64];
        ptr_group <= '0;
        cfg_activate <= 1'b1;
        activate_pulse = 1'b1;
        hook_kind = HOOK_NONE;
        hook_cycle = cycle;
      end

      // The mode unit moves the pointer at the edge into phase 0, so the barrier bits of a
      // load's own cycle are the ones the window decides on.
      if ((hook_kind == HOOK_PHASE_LOAD) && (phase == 3'd7)) begin
        ptr_ts <= pend_cfg[`EUF_CFG_STS_LSB+:64];
        ptr_group <= '0;
        cfg_activate <= 1'b1;
        activate_pulse = 1'b1;
        hook_kind = HOOK_NONE;
        hook_cycle = cycle;
      end

      if ((hook_kind == HOOK_BEAT_STEP) && beat_hook) begin
        ptr_group <= ptr_group + 1'b1;
        hook_kind = HOOK_NONE;
        hook_cycle = cycle;
      end

      if ((hook_kind == HOOK_BEAT_JUMP) && beat_hook) begin
        ptr_ts <= ptr_ts + T;
        ptr_group <= '0;
        hook_kind = HOOK_NONE;
        hook_cycle = cycle;
      end

      // The injector's earliest read train: read 0 in the cycle after the round start, read 1
      // four cycles later, and read k from the start of slot k - 1.
      if ((hook_kind == HOOK_BEAT_ROUND) && beat_hook) begin
        round_at = cycle + longint'(round_lead);
        hook_kind = HOOK_NONE;
        hook_cycle = cycle;
      end
      if (cycle == round_at) begin
        begin_round();
        round_at = -1;
        train_at = cycle + 1;
        train_next = 0;
      end
      if ((train_next >= 0) && (cycle == train_at)) begin
        rd_req <= 1'b1;
        rd_group <= rnd_group;
        rd_ts <= rnd_ts;
        rd_cell <= 4'((TILE + train_next) % 16);
        round_reads[rounds-1][(TILE+train_next)%16] = 1'b1;
        train_next++;
        next_read <= train_next;
        train_at = cycle + ((train_next <= 2) ? 4 : 8);
        if (train_next == 16) train_next = -1;
      end

      if (phase == 3'd7) begin
        read_slot <= read_slot + 1;
        if (run && (kslot == 15)) begin
          run <= 1'b0;
        end else if (run) begin
          kslot <= kslot + 1;
        end
        if ((!run || (kslot == 15)) && ((rounds == 0) || (next_read == 16))) begin
          if (start_req) begin
            start_req <= 1'b0;
            begin_round();
          end else if (auto_mode) begin
            decide();
          end
        end
      end
    end
  end

  task automatic begin_round();
    run <= 1'b1;
    kslot <= 0;
    next_read <= 0;
    read_slot <= 0;
    rnd_start <= 1'b1;
    rnd_ts <= ptr_ts;
    rnd_group <= ptr_group;
    round_ts[rounds] = ptr_ts;
    round_group[rounds] = int'(ptr_group);
    round_hits[rounds] = '0;
    round_reads[rounds] = '0;
    rounds++;
    round_skip <= read_skip;
    advance_ptr();
  endtask

  task automatic decide();
    bit wait_any, have_any;
    wait_any = seen_wait || other_wait;
    have_any = seen_have || other_have;
    if (wait_any && !(obey_force && seen_force && seen_have)) begin
      // idle slot
    end else if (have_any) begin
      begin_round();
    end else if (seen_near) begin
      skips++;
      advance_ptr();
    end else if (seen_past) begin
      skips += GROUPS - int'(ptr_group);
      ptr_group <= '0;
      ptr_ts <= ptr_ts + T;
    end
  endtask

  // READ RESPONSE CHECK
  typedef struct {
    longint at;
    logic [63:0] ts;
    int group;
    int cell_index;
    int round;
  } read_t;
  read_t pending[$];
  int rsp_errors = 0;
  int hits_total = 0;
  bit in_word1 = 1'b0;

  always @(posedge clk) begin
    if (rst_n && rd_req) begin
      pending.push_back('{cycle, rd_ts, int'(rd_group), int'(rd_cell), rounds - 1});
    end
    if (rst_n && rsp_valid) begin
      read_t r;
      if (pending.size() == 0) begin
        rsp_errors++;
        $error("response without a request at cycle %0d", cycle);
      end else begin
        r = pending[0];
        if (cycle != r.at + longint'(RD_LAT) + (in_word1 ? 64'd1 : 64'd0)) begin
          rsp_errors++;
          $error("response at cycle %0d for a request at %0d", cycle, r.at);
        end
        if (rsp_hit) begin
          if (rsp_data !== word_value(r.ts, r.group * 16 + r.cell_index, in_word1 ? 1 : 0)) begin
            rsp_errors++;
            $error("wrong data: ts %h group %0d cell %0d word %0d: %h expected %h", r.ts, r.group,
                   r.cell_index, in_word1, rsp_data[127:0], word_value(
                   r.ts, r.group * 16 + r.cell_index, in_word1 ? 1 : 0) [127:0]);
          end
        end
        if (!rsp_hit && !rsp_last) begin
          rsp_errors++;
          $error("miss without last at cycle %0d", cycle);
        end
        if (rsp_last) begin
          if (rsp_hit) begin
            round_hits[r.round][r.cell_index] = 1'b1;
            hits_total++;
            if (!in_word1) begin
              rsp_errors++;
              $error("hit with a single word at cycle %0d", cycle);
            end
          end
          void'(pending.pop_front());
          in_word1 = 1'b0;
        end else begin
          in_word1 = 1'b1;
        end
      end
    end
    if (!rst_n) begin
      pending.delete();
      in_word1 = 1'b0;
    end
  end

  // EVENT COUNTS
  int n_gap, n_dup, n_hdr_err, n_len_err, n_link_down, n_late, n_overflow;
  int n_flush;
  int n_load_first = 0;  // first cells on a held slot in the cycle after a load
  int n_refill;
  int n_stale_take;
  longint last_beat_cycle = 0;
  longint down_cycle = 0;
  longint force_rise = -1;


  always @(posedge clk) begin
    if (rst_n) begin
      n_gap += ev_gap;
      n_dup += ev_dup;
      n_hdr_err += ev_hdr_err;
      n_len_err += ev_len_err;
      n_link_down += ev_link_down;
      n_late += ev_late;
      n_overflow += ev_overflow;
      n_flush += stg_flush;
      // white-box count of refills, to show the recycling path ran
      n_refill += u_stg.w_refill;
      n_stale_take += u_stg.w_take && u_stg.w_stale;
      n_load_first += u_stg.w_first && u_stg.ptr_load && u_stg.w_held;
      if (s_axis_tvalid && s_axis_tready) last_beat_cycle = cycle;
      if (ev_link_down) down_cycle = cycle;
      if (stg_force && (force_rise < 0)) force_rise = data_beats_sent;
      if (!s_axis_tready) begin
        rsp_errors++;
        $error("tready low out of reset at cycle %0d", cycle);
      end
    end
  end

  // Staging edges, cycles with its clock off, starts, and round starts whose start select
  // names another slot than the round's group.
  int n_stg_edges, n_stg_off, n_starts, n_stale_select;

  always @(posedge clk_stg) begin
    if (rst_n) begin
      n_stg_edges++;
      n_starts += u_stg.do_start;
      n_stale_select += rnd_start && (stg_start_sel != (SLOTS'(1) << rnd_group[SLOT_W-1:0]));
    end
  end

  always @(posedge clk) begin
    if (rst_n) n_stg_off += !u_cg_stg.en_latch;
  end

  // CHECKS ON THE FREE CLOCK
  // The staging checker samples on the gated clock, so it sees only the edges that the gate
  // lets through, and its copy of the pointer is that of the last such edge. While gate_check
  // is set, these checks compare every round start and every first cell on a held slot with a
  // lookup of the slot registers at every edge of the free clock, against the pointer in force
  // and the round's group. The bench then moves the pointer only as the mode unit does.
  bit gate_check = 1'b0;
  int n_gate_closed = 0;  // cycles with the staging clock closed
  int n_gate_closed_moves = 0;  // pointer moves while the staging clock was closed
  int n_gate_first_moved = 0;  // first cells on a held slot in the cycle after a move
  int n_gate_start_reopened = 0;  // round starts at the first open edge after a closed one
  bit gate_was_closed = 1'b0;

  function automatic bit gate_behind(input logic [15:0] tag, input logic [8-SLOT_W:0] ghi,
                                     input logic [SLOT_W-1:0] slot, input logic [15:0] ref_tag,
                                     input logic [8:0] ref_group);
    logic signed [15:0] distance;
    distance = signed'(tag - ref_tag);
    return (distance < 0) || ((distance == 0) && ({ghi, slot} < ref_group));
  endfunction

  wire [SLOT_W-1:0] gate_w_slot = ing_wr_group[SLOT_W-1:0];
  wire [SLOT_W-1:0] gate_rnd_slot = rnd_group[SLOT_W-1:0];
  wire gate_first_stale = gate_behind(
      u_stg.u_slots.slot_tag_reg[gate_w_slot],
      u_stg.u_slots.slot_ghi_reg[gate_w_slot],
      gate_w_slot,
      ptr_ts[15:0],
      ptr_group
  );
  wire gate_start_fresh = (u_stg.u_slots.slot_state_reg[gate_rnd_slot] == 2'd2)
      && (u_stg.u_slots.slot_tag_reg[gate_rnd_slot] == rnd_ts[15:0])
      && (u_stg.u_slots.slot_ghi_reg[gate_rnd_slot] == rnd_group[8:SLOT_W]);
  wire [1:0] gate_scrub_state = u_stg.u_slots.scrub_age_state_reg;

  a_gate_first_age :
  assert property (@(posedge clk) disable iff (!rst_n || !gate_check)
      u_stg.w_first && u_stg.w_held |-> u_stg.w_stale == gate_first_stale);

  a_gate_start :
  assert property (@(posedge clk) disable iff (!rst_n || !gate_check)
      rnd_start |-> (u_stg.start_hit == gate_start_fresh)
      && (!gate_start_fresh || u_cg_stg.en_latch));

  a_gate_start_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !gate_check)
      u_stg.start_hit |-> (u_stg.v_start == (gate_rnd_slot == u_stg.v_slot))
      && (u_stg.u_slots.view_start == (gate_rnd_slot == u_stg.u_slots.view_slot))
      && (!u_stg.w_first || (u_stg.w_start == (gate_rnd_slot == u_stg.v_slot))));

  a_gate_scrub_start :
  assert property (@(posedge clk) disable iff (!rst_n || !gate_check)
      rnd_start && u_stg.u_slots.scrub_age_keep_reg
      && ((gate_scrub_state == 2'd1) || (gate_scrub_state == 2'd2))
      |-> u_stg.u_slots.scrub_start == (gate_rnd_slot == u_stg.u_slots.scrub_age_slot_reg));

  // In every case, whatever the gate does, a first cell follows a clocked edge, and the
  // pointer-jump judgement holds the value of the cycle before (the formal job stg_gate proves
  // both with the gate free).
  logic gate_edge_open_prev = 1'b0;
  logic gate_rst_prev = 1'b0;
  logic gate_jump_prev;
  logic gate_idle_prev;
  logic gate_back_prev;

  always @(posedge clk) begin
    gate_edge_open_prev <= u_cg_stg.en_latch;
    gate_rst_prev <= rst_n;
    gate_jump_prev <= u_stg.jump_ahead_next;
    gate_idle_prev <= u_stg.idle_ahead_next;
    gate_back_prev <= u_stg.back_ahead_next;
  end

  // The guard of the first cycle after a reset is in the antecedent, because disable iff sees
  // the value after this edge's update.
  a_gate_first_clocked :
  assert property (@(posedge clk) disable iff (!rst_n)
      gate_rst_prev && u_stg.w_first |-> gate_edge_open_prev);

  a_gate_ahead_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      gate_rst_prev |-> (u_stg.jump_ahead_reg == gate_jump_prev)
      && (u_stg.idle_ahead_reg == gate_idle_prev)
      && (!gate_idle_prev || (u_stg.back_ahead_reg == gate_back_prev)));

  always @(posedge clk) begin
    if (rst_n && gate_check) begin
      n_gate_closed += !u_cg_stg.en_latch;
      n_gate_closed_moves += !u_cg_stg.en_latch && (ptr_move != `EUF_MOVE_STAY);
      n_gate_first_moved += u_stg.w_first && u_stg.w_held && (ptr_move != `EUF_MOVE_STAY);
      n_gate_start_reopened += rnd_start && gate_was_closed && u_cg_stg.en_latch;
      gate_was_closed = !u_cg_stg.en_latch;
    end
  end

  // Updates that land on the slot of the view in the cycle of its lookup, and on the view
  // while it is held.
  int n_view_start, n_view_end, n_view_scrub, n_view_flush, n_view_take, n_view_close;
  int n_lookup_start;
  bit hook_taken;

  always @(posedge clk) begin
    if (rst_n) begin
      if (ing_nx_valid) begin
        n_view_start += u_stg.do_start && (u_stg.start_slot == u_stg.nx_slot);
        n_view_end += u_stg.end_now && (u_stg.rel_slot_reg == u_stg.nx_slot);
        n_view_scrub += u_stg.scrub_free && (stg_scrub_age == u_stg.nx_slot);
        n_view_flush += u_stg.flush;
      end else begin
        n_view_take += u_stg.w_take && (u_stg.w_slot == u_stg.v_slot);
        n_view_close += u_stg.w_close && !u_stg.wr_refill_reg
            && (u_stg.wr_slot_reg == u_stg.v_slot);
      end
      n_lookup_start += rd_req && u_stg.u_slots.lk_starting && u_stg.u_slots.lk_release;
      if (u_stg.w_first && (int'(ing_wr_group) == hook_group)) hook_taken = u_stg.w_take;
    end
  end

  task automatic clear_counts();
    n_view_start = 0;
    n_view_end = 0;
    n_view_scrub = 0;
    n_view_flush = 0;
    n_view_take = 0;
    n_view_close = 0;
    n_lookup_start = 0;
    hook_taken = 1'b0;
    n_gap = 0;
    n_dup = 0;
    n_hdr_err = 0;
    n_len_err = 0;
    n_link_down = 0;
    n_late = 0;
    n_overflow = 0;
    n_flush = 0;
    n_refill = 0;
    n_stale_take = 0;
    n_load_first = 0;
    force_rise = -1;
    rounds = 0;
    round_ts.delete();
    round_group.delete();
    round_hits.delete();
    round_reads.delete();
    skips = 0;
    data_beats_sent = 0;
  endtask

  task automatic show_counts();
    $display(
        "  rounds %0d skips %0d gap %0d dup %0d hdr %0d len %0d down %0d late %0d ovf %0d refill %0d",
        rounds, skips, n_gap, n_dup, n_hdr_err, n_len_err, n_link_down, n_late, n_overflow,
        n_refill);
    $display("  held %0d occupied %h rel %b wr %b", u_stg.held_cells, u_stg.occupied,
             u_stg.rel_act_reg, u_stg.wr_act_reg);
    $display("  ptr %h/%0d have %b wait %b near %b past %b force %b busy %b up %b", ptr_ts,
             ptr_group, stg_have, stg_wait, stg_near, stg_past, stg_force, busy, ing_up);
  endtask

  // Finds the round that released group (ts, g); -1 if none.
  function automatic int round_of(input logic [63:0] ts, input int g);
    for (int r = 0; r < rounds; r++) begin
      if ((round_ts[r] == ts) && (round_group[r] == g)) return r;
    end
    return -1;
  endfunction

  function automatic int ones(input logic [15:0] v);
    return $countones(v);
  endfunction

  // Checks that groups first..last of frame ts were released with every cell.
  task automatic expect_full(input logic [63:0] ts, input int first, input int last,
                             input string what);
    int bad;
    bad = 0;
    for (int g = first; g <= last; g++) begin
      int r;
      r = round_of(ts, g);
      if ((r < 0) || (round_hits[r] != 16'hFFFF)) begin
        if (bad < 4)
          $display("  group %0d: round %0d hits %h", g, r, (r < 0) ? 16'h0 : round_hits[r]);
        bad++;
      end
    end
    check(bad == 0, $sformatf(
          "%s: %0d of groups %0d..%0d not released whole", what, bad, first, last));
  endtask

  // COMMON SETUP
  longint reset_last_cycle = 0;  // last cycle with the reset low

  task automatic restart(input logic [1:0] src = `EUF_SRC_FULL, input int lto = LTO);
    rst_n = 1'b0;
    s_axis_tvalid <= 1'b0;
    gate_free = 1'b1;
    wake_pulse = 1'b0;
    auto_mode = 1'b0;
    other_have = 1'b0;
    other_wait = 1'b0;
    obey_force = 1'b1;
    read_skip = '0;
    start_req = 1'b0;
    act_cfg = make_cfg(1'b1, src, START_TS);
    act_cfg[`EUF_CFG_LTO_LSB+:16] = 16'(lto);
    pend_cfg = act_cfg;
    cfg_shadow = act_cfg;
    pend_armed = 1'b0;
    ptr_ts = START_TS;
    ptr_group = '0;
    hook_kind = HOOK_NONE;
    round_at = -1;
    train_at = -1;
    train_next = -1;
    hold_end = 1'b0;
    halted = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    reset_last_cycle = cycle - 1;
    @(negedge clk);
    clear_counts();
    pace_count = 0;
  endtask

  task automatic wait_rounds_idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic settle();
    repeat (8) @(negedge clk);
  endtask

  task automatic manual_start();
    start_req = 1'b1;
    while (start_req) @(negedge clk);
  endtask

  // TESTS
  task automatic test_normal();
    $display("test_normal");
    restart();
    auto_mode = 1'b1;
    send_frame(START_TS);
    send_frame(START_TS + T);
    wait_rounds_idle(800);
    expect_full(START_TS, 0, GROUPS - 1, "normal frame 0");
    expect_full(START_TS + T, 0, GROUPS - 1, "normal frame 1");
    check(
        (n_late == 0) && (n_overflow == 0) && (n_gap == 0) && (n_dup == 0) && (n_hdr_err == 0)
          && (n_len_err == 0) && (n_link_down == 0),
        "normal: no events");
    check(rounds == 2 * GROUPS, $sformatf("normal: %0d rounds", rounds));
    check(!busy, "normal: staging empty at the end");
    check(stg_wait && !stg_have && !stg_past, "normal: waits for the next frame");
  endtask

  // The virtual source waits for every group, so only force moves the pointer. The port fills
  // 31 slots and 12 cells of the 32nd before force rises.
  task automatic test_skew();
    int held_cells;
    $display("test_skew");
    restart();
    auto_mode  = 1'b1;
    other_wait = 1'b1;
    fork
      begin
        send_frame(START_TS);
        send_frame(START_TS + T);
        send_frame(START_TS + 2 * T);
      end
      begin
        wait (force_rise >= 0);
        held_cells = int'(force_rise / 8);
        check(rounds == 0, "skew: no round before force");
        check((held_cells >= (SLOTS - 1) * 16 + 12) && (held_cells <= (SLOTS - 1) * 16 + 13),
              $sformatf("skew: force raised with %0d cells sent", held_cells));
      end
    join
    check(force_rise >= 0, "skew: force raised");
    expect_full(START_TS, 0, GROUPS - 1, "skew frame 0");
    expect_full(START_TS + T, 0, GROUPS - 1, "skew frame 1");
    check((n_overflow == 0) && (n_late == 0), $sformatf(
          "skew: overflow %0d late %0d", n_overflow, n_late));
    check(n_refill > 0, $sformatf("skew: %0d refills into releasing slots", n_refill));
    wait_rounds_idle(3000);
    check(stg_have && !stg_force, "skew: holds q without force once the stream stops");
  endtask

  // A skew of 4,096 cycles against a second source that delivers late: rounds wait for it
  // and this port loses nothing.
  task automatic test_skew_window();
    longint t0;
    int late_groups;
    $display("test_skew_window");
    restart();
    auto_mode  = 1'b1;
    other_wait = 1'b1;
    fork
      begin
        send_frame(START_TS);
        send_frame(START_TS + T);
      end
      begin
        // the second source completes group n 4,096 cycles after this one does
        wait (data_beats_sent >= 128);
        t0 = cycle;
        forever begin
          int q;
          q = group_index(ptr_ts, int'(ptr_group));
          other_wait = (cycle - t0) < longint'(4096 + 136 * q);
          @(negedge clk);
        end
      end
    join_any
    disable fork;
    other_wait = 1'b0;
    wait_rounds_idle(6000);
    check(force_rise < 0, "skew window: force never raised");
    expect_full(START_TS, 0, GROUPS - 1, "skew window frame 0");
    expect_full(START_TS + T, 0, GROUPS - 1, "skew window frame 1");
    check((n_overflow == 0) && (n_late == 0), $sformatf(
          "skew window: overflow %0d late %0d", n_overflow, n_late));
  endtask

  // Group 0 is released with no reads in slots 3 to 8, so reads 10 to 15 slip past the end
  // of its round, while group SLOTS refills its slot. Refill cells 0 to 2 follow reads 0 to 2.
  // Cell 3 arrives before read 3, so the rest of the refill is dropped and one overflow is
  // counted.
  task automatic test_unsafe();
    int r;
    int missing;
    $display("test_unsafe");
    restart();
    fork
      send_frame(START_TS);
      begin
        // start the round three cells before the refill group begins
        wait (data_beats_sent >= SLOTS * 128 - 24);
        read_skip = 16'h01F8;
        manual_start();
        read_skip = '0;
        auto_mode = 1'b1;
      end
    join
    wait_rounds_idle(5000);
    r = round_of(START_TS, 0);
    check((r == 0) && (round_hits[0] == 16'hFFFF), "unsafe: old group hit on every read");
    r = round_of(START_TS, SLOTS);
    check((r >= 0) && (round_hits[r] == 16'h0007), $sformatf(
          "unsafe: refill kept cells 0 to 2, hits %h", (r < 0) ? 16'h0 : round_hits[r]));
    // The slipped reads hold back the next rounds while the staging is full, so a few groups
    // right after the refill find their slots still held. Each of them is one overflow.
    missing = 0;
    for (int g = 1; g < GROUPS; g++) begin
      r = round_of(START_TS, g);
      if ((g != SLOTS) && ((r < 0) || (round_hits[r] != 16'hFFFF))) begin
        missing++;
        check((g > SLOTS) && (g <= SLOTS + 4), $sformatf("unsafe: group %0d lost", g));
      end
    end
    check(n_overflow == 1 + missing, $sformatf(
          "unsafe: %0d overflows for %0d lost groups", n_overflow, missing));
    check(n_late == 0, "unsafe: nothing late");
  endtask

  // The pointer holds at group 0 for a whole frame. Groups SLOTS to 63 find their slot full.
  task automatic test_overflow();
    $display("test_overflow");
    restart();
    obey_force = 1'b0;
    send_frame(START_TS);
    repeat (20) @(negedge clk);
    check(n_overflow == GROUPS - SLOTS, $sformatf("overflow: %0d overflows", n_overflow));
    check(stg_force && stg_have, "overflow: force with the staging full");
    auto_mode = 1'b1;
    wait_rounds_idle(SLOTS * 140 + 200);
    expect_full(START_TS, 0, SLOTS - 1, "overflow held groups");
    check(round_of(START_TS, SLOTS) < 0, "overflow: dropped group gets no round");
    check(n_late == 0, "overflow: nothing late");
    check(!busy, "overflow: staging empty at the end");
  endtask

  // The pointer moves from group 0 to group 20 while the first groups are held.
  task automatic test_late_stale();
    localparam int HOLD = (SLOTS > 8) ? 8 : SLOTS - 1;
    $display("test_late_stale");
    restart();
    fork
      send_frame(START_TS);
      begin
        wait (data_beats_sent >= HOLD * 128 + 16);
        @(negedge clk);
        ptr_group = 9'd20;
        repeat (40) @(negedge clk);
        check(n_late == HOLD, $sformatf("stale: %0d late after the pointer move", n_late));
        auto_mode = 1'b1;
      end
    join
    wait_rounds_idle(600);
    check(n_late == 20, $sformatf("late: %0d late groups", n_late));
    check(round_of(START_TS, 3) < 0, "late: stale group never released");
    expect_full(START_TS, 20, GROUPS - 1, "late later groups");
    check(n_overflow == 0, "late: no overflow");

    // A header behind the pointer is inside the window, so the frame is taken and its
    // groups are late.
    auto_mode = 1'b0;
    ptr_ts = START_TS + 3 * T;
    ptr_group = '0;
    send_frame(START_TS + T, 4 * 128);
    settle();
    check((n_hdr_err == 0) && (u_ing.pos_ts_reg == START_TS + T) && (n_late == 24), $sformatf(
          "late: frame behind the pointer taken (hdr %0d late %0d)", n_hdr_err, n_late));
  endtask

  // The pointer passes group 0 unreleased a cycle before group SLOTS reaches its slot, so the
  // arriving group frees the stale slot itself, ahead of the scrubber.
  task automatic test_stale_arrival();
    int r;
    $display("test_stale_arrival");
    restart();
    obey_force = 1'b0;
    fork
      send_frame(START_TS);
      begin
        wait (data_beats_sent >= SLOTS * 128 + 3);
        @(negedge clk);
        ptr_group = 9'd1;
      end
    join
    settle();
    check((n_late == 1) && (n_overflow == GROUPS - SLOTS - 1), $sformatf(
          "stale arrival: late %0d overflow %0d", n_late, n_overflow));
    // With four slots the scrubber visits slot 0 every four cycles and may free it first.
    if (SLOTS == 32) check(n_stale_take == 1, "stale arrival: freed by the arriving group");
    auto_mode = 1'b1;
    wait_rounds_idle(SLOTS * 140 + 200);
    expect_full(START_TS, 1, SLOTS, "stale arrival groups");
    check(round_of(START_TS, 0) < 0, "stale arrival: stale group never released");
  endtask

  // A pointer load far ahead of the held groups, as on an idle commit, flushes the staging
  // without events. The rest of the frame is then late at the ingress.
  task automatic test_jump();
    $display("test_jump");
    restart();
    fork
      send_frame(START_TS);
      begin
        wait (data_beats_sent >= 4 * 128);
        @(negedge clk);
        check(busy && stg_have, "jump: holds groups before the load");
        // An activation on a halted fabric loads the pointer with the pending START_TS.
        pend_cfg[`EUF_CFG_STS_LSB+:64] = START_TS + 64'h1_0000;
        halted = 1'b1;
        @(negedge clk);
        ptr_ts = START_TS + 64'h1_0000;
        cfg_activate = 1'b1;
        #0;
        check(!stg_have && !stg_near && !stg_force, "jump: no barrier bits in the load cycle");
        @(negedge clk);
        cfg_activate = 1'b0;
        halted = 1'b0;
        @(negedge clk);
        check(!busy && (n_late == 0), "jump: flushed without late events");
      end
    join
    settle();
    check((n_late == GROUPS - 4) && (n_overflow == 0), $sformatf(
          "jump: %0d late groups after the load", n_late));
  endtask

  // NEAR from held groups alone: group SLOTS overflows, group SLOTS + 1 is held, and the
  // stream has moved on to the next frame when the pointer reaches group SLOTS.
  task automatic test_near();
    $display("test_near");
    restart();
    obey_force = 1'b0;
    fork
      send_frame(START_TS);
      begin
        wait (data_beats_sent >= SLOTS * 128 + 8);
        @(negedge clk);
        ptr_group = 9'd2;
      end
    join
    send_frame(START_TS + T, 0);
    settle();
    ptr_group = 9'(SLOTS);
    repeat (2 * SLOTS) @(negedge clk);
    check(stg_near && stg_past && !stg_wait && !stg_have, $sformatf(
          "near: held later group of the frame (near %b past %b wait %b have %b)",
          stg_near,
          stg_past,
          stg_wait,
          stg_have
          ));
    ptr_group = 9'(GROUPS - 1);
    @(negedge clk);
    check(!stg_near && stg_past, "near: nothing held or expected at or after q");
  endtask

  // Random soak: the second source runs late by a random skew, the reader slips at random and
  // the stream pauses between frames. Every hit is checked for data, and every group that is
  // not released whole must be accounted for by a late or overflow event.
  task automatic test_soak(input int iteration);
    int skew;
    int lost;
    longint t0;
    skew = $urandom_range((iteration + 1) * 1750, iteration * 1750);
    $display("test_soak %0d: skew %0d", iteration, skew);
    restart();
    auto_mode  = 1'b1;
    other_wait = 1'b1;
    fork
      begin
        send_frame(START_TS);
        idle_cycles($urandom_range(200));
        send_frame(START_TS + T);
      end
      begin
        wait (data_beats_sent >= 128);
        t0 = cycle;
        forever begin
          int q;
          q = group_index(ptr_ts, int'(ptr_group));
          other_wait = (q < 2 * GROUPS) && ((cycle - t0) < longint'(skew) + longint'(136 * q));
          other_have = (q < 2 * GROUPS) && !other_wait;
          if (phase == 3'd2)
            read_skip = ($urandom_range(7) == 0) ? 16'(7 << $urandom_range(12)) : '0;
          @(negedge clk);
        end
      end
    join_any
    while (group_index(ptr_ts, int'(ptr_group)) < 2 * GROUPS) @(negedge clk);
    disable fork;
    wait_rounds_idle(300);
    other_wait = 1'b0;
    other_have = 1'b0;
    read_skip = '0;
    lost = 0;
    for (int f = 0; f < 2; f++) begin
      for (int g = 0; g < GROUPS; g++) begin
        int r;
        r = round_of(START_TS + f * T, g);
        if ((r < 0) || (round_hits[r] != 16'hFFFF)) begin
          lost++;
          if (lost <= 3)
            $display("  lost frame %0d group %0d hits %h", f, g, (r < 0) ? 16'h0 : round_hits[r]);
        end
      end
    end
    $display("  %0d groups lost, %0d late, %0d overflow, %0d refills", lost, n_late, n_overflow,
             n_refill);
    check(lost <= n_late + n_overflow, $sformatf(
          "soak: %0d groups lost, %0d late and %0d overflow counted", lost, n_late, n_overflow));
    if ((skew < 3500) && (SLOTS == 32))
      check(lost == 0, "soak: skew inside the window loses nothing");
  endtask

  // Barrier bits through one group's arrival, then PAST, an inactive port and a port added by
  // an armed pending configuration.
  task automatic test_barrier();
    $display("test_barrier");
    restart();
    @(negedge clk);
    check(!stg_have && stg_wait && stg_near && !stg_past && !stg_force,
          "barrier: presumed up and waiting for q before the first header");
    fork
      send_frame(START_TS);
      begin
        wait (data_beats_sent >= 20);
        check(stg_wait && !stg_have && stg_near && !stg_past, "barrier: waits while filling q");
        wait (data_beats_sent >= 130);
        repeat (4) @(negedge clk);
        check(stg_have && !stg_wait && stg_near && stg_past && !stg_force,
              "barrier: have once q is complete, past once group 1 starts");
        ptr_group = 9'd40;
        repeat (2) @(negedge clk);
        check(stg_wait && !stg_have && !stg_past, "barrier: waits for a later q");
        ptr_ts = START_TS - T;
        ptr_group = 9'd3;
        @(negedge clk);
        check(stg_past && !stg_wait && !stg_have && !stg_near,
              "barrier: past for an earlier frame");
        ptr_ts = START_TS;
        ptr_group = 9'd0;
      end
    join
    repeat (50) @(negedge clk);

    // inactive at a quarter of the sources: frames are dropped silently
    restart(`EUF_SRC_QUARTER);
    send_frame(START_TS);
    repeat (20) @(negedge clk);
    check(!stg_have && !stg_wait && !stg_past && !busy && (n_hdr_err == 0),
          "barrier: inactive port holds nothing and reports nothing");

    // armed pending adds the port from START_TS + 4T
    restart(`EUF_SRC_QUARTER);
    pend_cfg = make_cfg(1'b1, `EUF_SRC_FULL, START_TS + 4 * T);
    cfg_shadow = pend_cfg;
    pend_armed = 1'b1;
    ptr_ts = START_TS + 4 * T;
    ptr_group = 9'd5;
    send_stub(START_TS + 3 * T);
    settle();
    check(!u_ing.stream_reg && (n_hdr_err == 0), "pending: frame before START_TS dropped quietly");
    send_frame(START_TS + 4 * T, 128 + 64);
    repeat (4) @(negedge clk);
    check(ing_start_passed, "pending: start passed");
    check(stg_past && !stg_wait && !stg_have, "pending: active for q at START_TS, past its frame");
    ptr_ts = START_TS + 3 * T;
    @(negedge clk);
    check(!stg_wait && !stg_past && !stg_near, "pending: inactive before START_TS");
    ptr_ts = START_TS + 5 * T;
    ptr_group = 9'd0;
    send_frame(START_TS + 6 * T, 128 + 64);
    repeat (20) @(negedge clk);
    check(ing_start_far, "pending: stream more than a frame past START_TS");

    // activation that makes the port inactive flushes the staging
    check(busy, "pending: holds cells before the flush");
    act_cfg = make_cfg(1'b1, `EUF_SRC_QUARTER, START_TS);
    @(negedge clk);
    cfg_activate = 1'b1;
    @(negedge clk);
    cfg_activate = 1'b0;
    repeat (3) @(negedge clk);
    check(!busy, "activate: inactive port flushed");
  endtask

  // Sequence rules: duplicate, gap, header errors, resynchronisation.
  task automatic test_sequence();
    logic [127:0] h;
    $display("test_sequence");
    restart();
    auto_mode = 1'b1;
    send_frame(START_TS);
    send_stub(START_TS);  // duplicate
    settle();
    check(n_dup == 1, "sequence: duplicate counted");
    // A gap is accepted only within one frame of the pointer's frame.
    wait (ptr_ts == START_TS + T);
    send_frame(START_TS + 2 * T);  // gap of one frame
    check(n_gap == 1, "sequence: gap counted");
    send_stub(START_TS + 64'h10_0000);  // flipped high bit, far ahead
    settle();
    check(n_hdr_err == 1, "sequence: far header is an error");
    send_frame(START_TS + 3 * T);  // the true next frame resumes
    h = header_value(START_TS + 4 * T, TILE, CBLK);
    h[`EUF_IH_SYNC_LSB] = ~h[`EUF_IH_SYNC_LSB];
    send_stub(START_TS + 4 * T, h);
    h = header_value(START_TS + 4 * T, (TILE + 1) % 16, CBLK);
    send_stub(START_TS + 4 * T, h);
    h = header_value(START_TS + 4 * T, TILE, CBLK + 1);
    send_stub(START_TS + 4 * T, h);
    settle();
    check(n_hdr_err == 4, $sformatf("sequence: sync, port and count errors (%0d)", n_hdr_err));
    send_stub(START_TS + 4 * T + 2);  // forward by part of a frame
    settle();
    check(n_hdr_err == 5, "sequence: misaligned header is an error");
    wait_rounds_idle(1000);
    expect_full(START_TS, 0, GROUPS - 1, "sequence frame 0");
    expect_full(START_TS + 2 * T, 0, GROUPS - 1, "sequence frame 2");
    expect_full(START_TS + 3 * T, 0, GROUPS - 1, "sequence frame 3");
    check(round_of(START_TS + T, 0) < 0 || round_hits[round_of(START_TS+T, 0)] == 0,
          "sequence: skipped frame never held");

    check((n_len_err == 0) && (n_late == 0) && (n_overflow == 0), "sequence: no other events");

    // A stream restarted far ahead resynchronises on two headers in sequence, here header-only
    // frames back to back. Both are still dropped as more than a frame ahead of the pointer.
    auto_mode = 1'b0;
    idle_cycles(1);
    put_beat(header_value(START_TS + 64'h4000, TILE, CBLK), 1'b1);
    put_beat(header_value(START_TS + 64'h4000 + T, TILE, CBLK), 1'b1);
    settle();
    check(n_hdr_err == 7, $sformatf("resync: far frames dropped (%0d)", n_hdr_err));
    check(stg_past && !stg_wait, "resync: stream tracked past q");
    check(n_len_err == 0, "resync: dropped frames are not length errors");

    // Within the window a header error followed by its successor is accepted as a new start.
    ptr_ts = START_TS + 64'h4000 + 3 * T;
    ptr_group = '0;
    send_stub(START_TS + 64'h4000 + 2 * T + 2);
    send_stub(START_TS + 64'h4000 + 3 * T + 2);
    settle();
    check((n_hdr_err == 8) && (n_len_err == 1) && (n_gap == 1) && (n_dup == 1), $sformatf(
          "resync: in-window restart accepted (hdr %0d len %0d)", n_hdr_err, n_len_err));
  endtask

  // Frame length errors.
  task automatic test_length();
    int r;
    $display("test_length");
    restart();
    auto_mode = 1'b1;
    send_frame(START_TS, 5 * 128 + 3 * 8 + 4);  // short inside group 5
    settle();
    check(n_len_err == 1, "length: short frame counted");
    send_frame(START_TS + T, -1, 3);  // long by three beats
    settle();
    check(n_len_err == 2, "length: long frame counted");
    // A header-only frame and the next header back to back, so the second header is checked
    // against the sequence the first one set a cycle earlier.
    idle_cycles(1);
    send_frame(START_TS + 2 * T, 0);
    send_frame(START_TS + 3 * T);
    check(n_len_err == 3, "length: empty frame counted");
    check((n_gap == 0) && (n_dup == 0), "length: back-to-back header in sequence");
    wait_rounds_idle(1000);
    expect_full(START_TS, 0, 4, "length short frame head");
    r = round_of(START_TS, 5);
    check((r < 0) || (round_hits[r] == 0), "length: cut group not held");
    expect_full(START_TS + T, 0, GROUPS - 1, "length long frame");
    expect_full(START_TS + 3 * T, 0, GROUPS - 1, "length after errors");
    check(n_hdr_err == 0, "length: no header errors");

    // A one-beat frame and the next header back to back, so that header is checked against
    // the sequence set two beats earlier.
    auto_mode = 1'b0;
    ptr_ts = START_TS + 4 * T;
    ptr_group = '0;
    idle_cycles(1);
    send_frame(START_TS + 4 * T, 1);
    send_frame(START_TS + 5 * T, 0);
    settle();
    check((n_len_err == 5) && (n_gap == 0) && (n_dup == 0) && (n_hdr_err == 0), $sformatf(
          "length: header two beats after a header in sequence (len %0d gap %0d hdr %0d)",
          n_len_err,
          n_gap,
          n_hdr_err
          ));
  endtask

  // Link down in the middle of a group, then garbage, then a new stream.
  task automatic test_link();
    int r;
    $display("test_link");
    restart();
    act_cfg[`EUF_CFG_LTO_LSB+:16] = 16'(LTO_SHORT);
    auto_mode = 1'b1;
    send_frame(START_TS, 3 * 128 + 40, 0, 1'b1);
    idle_cycles(LTO_SHORT - 20);
    check(n_link_down == 0 && ing_up, "link: still up before the timeout");
    idle_cycles(40);
    check(n_link_down == 1 && !ing_up, "link: down once after the timeout");
    // The port goes down after LTO_SHORT cycles without a beat, and the event follows one
    // cycle behind the input register.
    check(down_cycle - last_beat_cycle == longint'(LTO_SHORT) + 64'd2, $sformatf(
          "link: event %0d cycles after the last beat", down_cycle - last_beat_cycle));
    check(!stg_wait && !stg_have, "link: down port neither waits nor has");
    for (int i = 0; i < 20; i++) put_beat(beat_value(START_TS, 100, i % 8), i == 10);
    check(!ing_up && (n_hdr_err == 0), "link: garbage while down is dropped quietly");
    send_frame(START_TS + T);
    check(ing_up && (n_link_down == 1), "link: up again after a header, one event");
    wait_rounds_idle(1000);
    expect_full(START_TS, 0, 2, "link groups before the loss");
    r = round_of(START_TS, 3);
    check((r < 0) || (round_hits[r] == 0), "link: group cut by the loss not held");
    expect_full(START_TS + T, 0, GROUPS - 1, "link new stream");
    check(n_link_down == 2, "link: down again once the stream stops");
  endtask

  // Reset in the middle of a frame, then a read in the first cycle after reset.
  task automatic test_reset();
    longint release_cycle;
    int hits_before;
    $display("test_reset");
    restart();
    auto_mode = 1'b1;
    fork
      send_frame(START_TS);
      begin
        // The driver holds its beat through the reset, so it is taken in the first cycle after.
        wait (data_beats_sent >= 700);
        @(posedge clk);
        rst_n <= 1'b0;
        repeat (4) @(negedge clk);
        check(!s_axis_tready, "reset: tready low in reset");
        @(posedge clk);
        rst_n <= 1'b1;
        release_cycle = cycle;
        @(negedge clk);
        check(!busy && ing_up && stg_wait && !stg_have && !stg_past,
              "reset: staging cleared, port presumed up and waiting");
        @(negedge clk);
        check(last_beat_cycle == release_cycle + 1, "reset: beat taken in the first cycle after");
      end
    join
    clear_counts();
    send_frame(START_TS + T);
    wait_rounds_idle(600);
    expect_full(START_TS + T, 0, GROUPS - 1, "reset next frame");
    check(round_of(START_TS, 0) < 0, "reset: no round of the broken frame");

    // read in the first cycle after reset
    hits_before = hits_total;
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(negedge clk);
    @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
    force rd_req = 1'b1;
    rd_group = 9'd0;
    rd_ts = START_TS;
    rd_cell = 4'd0;
    @(negedge clk);
    release rd_req;
    rd_req = 1'b0;
    repeat (RD_LAT + 1) @(negedge clk);
    check((pending.size() == 0) && (rsp_errors == 0) && (hits_total == hits_before),
          "reset: read after reset answered on time with a miss");
  endtask

  // The nack inputs are taken in phase 0 of the nack window. The shadow configuration holds the
  // committed word from the commit request on, which is at least one window earlier, so each
  // case loads the shadow at a clock edge and samples the bits half a cycle into the cycle one
  // window later.
  task automatic load_shadow(input logic [`EUF_CFG_W-1:0] cfg);
    @(posedge clk);
    cfg_shadow <= cfg;
    repeat (`EUF_SLOT_CYCLES) @(posedge clk);
    @(negedge clk);
  endtask

  task automatic test_start_bits();
    logic [`EUF_CFG_W-1:0] cfg;
    $display("test_start_bits");
    restart();
    auto_mode = 1'b1;
    send_frame(START_TS, 128);
    send_frame(START_TS + T, 128);
    settle();

    // a layout change for a later START_TS on a running fabric
    load_shadow(make_cfg(1'b1, `EUF_SRC_FULL, START_TS - 8 * T));
    check(ing_start_passed && ing_start_far, "start: settled on an old START_TS");
    load_shadow(make_cfg(1'b1, `EUF_SRC_HALF, START_TS + 16 * T));
    check(!ing_start_passed && !ing_start_far, $sformatf(
          "start: later START_TS not passed in the nack phase (passed %b far %b)",
          ing_start_passed,
          ing_start_far
          ));

    // a resume by commit with START_TS at the stream
    load_shadow(make_cfg(1'b1, `EUF_SRC_FULL, START_TS + T));
    check(ing_start_passed && !ing_start_far, $sformatf(
          "start: resume at the stream passed, not far (passed %b far %b)",
          ing_start_passed,
          ing_start_far
          ));

    // one frame behind is not far, a spectrum more is, and T follows the shadow format
    load_shadow(make_cfg(1'b1, `EUF_SRC_FULL, START_TS));
    check(ing_start_passed && !ing_start_far, "start: one frame behind is not far");
    load_shadow(make_cfg(1'b1, `EUF_SRC_FULL, START_TS - 1));
    check(ing_start_passed && ing_start_far, "start: more than one frame behind is far");
    cfg = make_cfg(1'b1, `EUF_SRC_FULL, START_TS - 1);
    cfg[`EUF_CFG_FMT_BIT] = `EUF_FMT_4B;
    load_shadow(cfg);
    check(ing_start_passed && !ing_start_far, "start: within one 4+4 frame is not far");
    cfg[`EUF_CFG_STS_LSB+:64] = START_TS + T - 2 * T - 1;
    load_shadow(cfg);
    check(ing_start_far, "start: more than one 4+4 frame behind is far");
    load_shadow(make_cfg(1'b1, `EUF_SRC_FULL, START_TS + T + 1));
    check(!ing_start_passed && !ing_start_far, "start: a spectrum ahead of the stream");
    // The pending copy is not the source: a different pending START_TS changes nothing.
    pend_cfg = make_cfg(1'b1, `EUF_SRC_FULL, START_TS - 8 * T);
    repeat (4) @(negedge clk);
    check(!ing_start_passed && !ing_start_far, "start: taken from the shadow, not from pending");
    pend_cfg = act_cfg;

    // A header that moves the stream onto START_TS shows in the bits from the next cycle.
    auto_mode = 1'b0;
    ptr_ts = START_TS + T;
    ptr_group = '0;
    load_shadow(make_cfg(1'b1, `EUF_SRC_FULL, START_TS + 2 * T));
    check(!ing_start_passed && !ing_start_far, "start: stream a frame short of START_TS");
    fork
      send_stub(START_TS + 2 * T);
      begin
        wait (u_ing.pos_ts_reg == START_TS + 2 * T);
        @(posedge clk);
        @(negedge clk);
        check(ing_start_passed && !ing_start_far, $sformatf(
              "start: passed from the cycle after the header (passed %b far %b)",
              ing_start_passed,
              ing_start_far
              ));
      end
    join
    settle();
    cfg_shadow = act_cfg;
  endtask

  // On a halted fabric the stream stops two groups and a part into frame A and the port goes
  // down. It keeps its position, so the layout check still counts the header it took, but it
  // has no stream, so a load two to four frames back is not far in either format. The load
  // back by two frames empties the staging, and the frame at the loaded START_TS is kept whole.
  task automatic test_start_far_down();
    logic [`EUF_CFG_W-1:0] cfg;
    logic [63:0] load_ts;
    $display("test_start_far_down");
    restart(`EUF_SRC_FULL, LTO_SHORT);
    halted = 1'b1;
    send_frame(START_TS, 2 * 128 + 40);
    load_shadow(make_cfg(1'b1, `EUF_SRC_FULL, START_TS - 2 * T));
    check(ing_up && ing_start_passed && ing_start_far, "far down: far while the stream runs");

    // link loss
    while (!ev_link_down) @(negedge clk);
    @(negedge clk);
    check(down_cycle - last_beat_cycle == longint'(LTO_SHORT) + 64'd2, $sformatf(
          "far down: LINK_DOWN %0d cycles after the last beat", down_cycle - last_beat_cycle));
    check(!ing_up && ing_start_passed && !ing_start_far, $sformatf(
          "far down: far clear from the cycle after LINK_DOWN (passed %b far %b)",
          ing_start_passed,
          ing_start_far
          ));
    idle_cycles(150);
    check(n_link_down == 1, "far down: one link loss");

    // loads back, both formats
    for (int back = 2; back <= 4; back++) begin
      load_shadow(make_cfg(1'b1, `EUF_SRC_FULL, START_TS - 64'(back) * T));
      check(ing_start_passed && !ing_start_far, $sformatf(
            "far down: %0d frames back at 8+8 (passed %b far %b)",
            back,
            ing_start_passed,
            ing_start_far
            ));
      cfg = make_cfg(1'b1, `EUF_SRC_FULL, START_TS - 64'(back) * 64'd8);
      cfg[`EUF_CFG_FMT_BIT] = `EUF_FMT_4B;
      load_shadow(cfg);
      check(ing_start_passed && !ing_start_far, $sformatf(
            "far down: %0d frames back at 4+4 (passed %b far %b)",
            back,
            ing_start_passed,
            ing_start_far
            ));
    end

    // load of the halted fabric at the edge into phase 0, as the mode unit makes it
    load_ts = START_TS - 2 * T;
    cfg = make_cfg(1'b1, `EUF_SRC_FULL, load_ts);
    cfg[`EUF_CFG_LTO_LSB+:16] = 16'(LTO_SHORT);
    load_shadow(cfg);
    pend_cfg = cfg;
    act_cfg = cfg;
    hook_kind = HOOK_PHASE_LOAD;
    while (hook_kind != HOOK_NONE) @(negedge clk);
    halted = 1'b0;
    auto_mode = 1'b1;
    @(negedge clk);
    check(ing_up && !ing_start_far && stg_wait && !stg_have && (u_stg.occupied == '0), $sformatf(
          "far down: after the load up %b far %b wait %b have %b occupied %h",
          ing_up,
          ing_start_far,
          stg_wait,
          stg_have,
          u_stg.occupied
          ));
    send_frame(load_ts);
    settle();
    check(ing_start_passed && !ing_start_far, "far down: the new stream at START_TS is not far");
    wait_rounds_idle(1000);
    expect_full(load_ts, 0, GROUPS - 1, "far down frame at the loaded START_TS");
    check(
        (n_late == 0) && (n_overflow == 0) && (n_gap == 0) && (n_dup == 0) && (n_hdr_err == 0)
          && (n_len_err == 1) && (skips == 0),
        $sformatf(
        "far down: late %0d overflow %0d gap %0d dup %0d header %0d length %0d skips %0d",
        n_late,
        n_overflow,
        n_gap,
        n_dup,
        n_hdr_err,
        n_len_err,
        skips
        ));
  endtask

  // HIGH WATER OF THE LAYOUT TERM
  // The cases run on a halted fabric at (A, 0), A = START_TS. The port holds groups 0 and 1 of
  // frame A + T, goes down, and restarts behind with a header-only frame A, as an F-engine that
  // restarts at the pointer does. Its position is then A, while the staging still holds groups
  // of A + T, so a layout change at A + T must be refused until a load empties the staging.
  function automatic logic [`EUF_CFG_W-1:0] layout_cfg(input logic [63:0] start_ts);
    logic [`EUF_CFG_W-1:0] cfg;
    cfg = make_cfg(1'b1, `EUF_SRC_FULL, start_ts);
    cfg[`EUF_CFG_FMT_BIT] = `EUF_FMT_4B;
    cfg[`EUF_CFG_LTO_LSB+:16] = 16'(LTO_SHORT);
    return cfg;
  endfunction

  task automatic wait_link_down();
    while (!ev_link_down) @(negedge clk);
    @(negedge clk);
  endtask

  // Load of the halted fabric at the edge into phase 0, as the mode unit makes it, without a
  // change of layout.
  task automatic halted_load(input logic [63:0] load_ts);
    logic [`EUF_CFG_W-1:0] cfg;
    cfg = make_cfg(1'b1, `EUF_SRC_FULL, load_ts);
    cfg[`EUF_CFG_LTO_LSB+:16] = 16'(LTO_SHORT);
    load_shadow(cfg);
    pend_cfg = cfg;
    act_cfg  = cfg;
    hook_kind = HOOK_PHASE_LOAD;
    while (hook_kind != HOOK_NONE) @(negedge clk);
    @(negedge clk);
  endtask

  task automatic held_ahead_restart_behind(input string what);
    restart(`EUF_SRC_FULL, LTO_SHORT);
    halted = 1'b1;
    send_frame(START_TS + T, 2 * 128 + 40);
    wait_link_down();
    send_frame(START_TS, 0);
    settle();
    check(ing_up && (u_ing.pos_ts_reg == START_TS) && (u_stg.occupied[1:0] == 2'b11)
            && ($countones(u_stg.occupied) == 2), $sformatf(
          "%s: restarted at A with groups 0 and 1 of A + T held (up %b position %h occupied %h)",
          what,
          ing_up,
          u_ing.pos_ts_reg,
          u_stg.occupied
          ));
    load_shadow(layout_cfg(START_TS + T));
    check(ing_start_passed && !ing_start_far, $sformatf(
          "%s: layout change at the held frame refused (passed %b far %b)",
          what,
          ing_start_passed,
          ing_start_far
          ));
    load_shadow(layout_cfg(START_TS + T + 1));
    check(!ing_start_passed && !ing_start_far, $sformatf(
          "%s: layout change a spectrum past the held frame taken (passed %b far %b)",
          what,
          ing_start_passed,
          ing_start_far
          ));
  endtask

  // The port goes down again and a load a frame back empties the staging. Only the position
  // counts after it.
  task automatic test_start_high_water();
    $display("test_start_high_water");
    held_ahead_restart_behind("high water");

    wait_link_down();
    halted_load(START_TS - T);
    check((n_flush == 1) && (u_stg.occupied == '0) && !u_ing.stream_reg, $sformatf(
          "high water: one flush with the port down (flushes %0d occupied %h stream %b)",
          n_flush,
          u_stg.occupied,
          u_ing.stream_reg
          ));
    load_shadow(layout_cfg(START_TS + T));
    check(!ing_start_passed && !ing_start_far, $sformatf(
          "high water: layout change at the flushed frame taken (passed %b far %b)",
          ing_start_passed,
          ing_start_far
          ));
    load_shadow(layout_cfg(START_TS));
    check(ing_start_passed && !ing_start_far, $sformatf(
          "high water: layout change at the down port's position refused (passed %b far %b)",
          ing_start_passed,
          ing_start_far
          ));
    check(
        (n_late == 0) && (n_overflow == 0) && (n_gap == 0) && (n_dup == 0) && (n_hdr_err == 0)
          && (n_len_err == 2) && (n_link_down == 2),
        $sformatf(
        "high water: late %0d overflow %0d gap %0d dup %0d header %0d length %0d down %0d",
        n_late,
        n_overflow,
        n_gap,
        n_dup,
        n_hdr_err,
        n_len_err,
        n_link_down
        ));
  endtask

  // The restarted stream at A is still up when a load a frame back empties the staging. The
  // flush keeps frame A, whose groups could still come, and drops A + T. After the stream
  // goes down and restarts behind at A - T, frame A still refuses a layout change.
  task automatic test_start_high_water_live();
    $display("test_start_high_water_live");
    held_ahead_restart_behind("high water live");

    halted_load(START_TS - T);
    check((n_flush == 1) && (u_stg.occupied == '0) && u_ing.stream_reg && (n_link_down == 1),
          $sformatf(
          "high water live: one flush with the stream up (flushes %0d occupied %h stream %b)",
          n_flush,
          u_stg.occupied,
          u_ing.stream_reg
          ));
    load_shadow(layout_cfg(START_TS + T));
    check(!ing_start_passed && !ing_start_far, $sformatf(
          "high water live: layout change at the flushed frame taken (passed %b far %b)",
          ing_start_passed,
          ing_start_far
          ));

    wait_link_down();
    send_frame(START_TS - T, 0);
    settle();
    check(ing_up && (u_ing.pos_ts_reg == START_TS - T), $sformatf(
          "high water live: restarted at A - T (up %b position %h)", ing_up, u_ing.pos_ts_reg));
    load_shadow(layout_cfg(START_TS));
    check(ing_start_passed && !ing_start_far, $sformatf(
          "high water live: layout change at the stream's frame kept by the flush refused (passed %b far %b)",
          ing_start_passed,
          ing_start_far
          ));
    load_shadow(layout_cfg(START_TS + 1));
    check(!ing_start_passed && !ing_start_far, $sformatf(
          "high water live: layout change a spectrum past it taken (passed %b far %b)",
          ing_start_passed,
          ing_start_far
          ));
    check(
        (n_late == 0) && (n_overflow == 0) && (n_gap == 0) && (n_dup == 0) && (n_hdr_err == 0)
          && (n_len_err == 3) && (n_link_down == 2),
        $sformatf(
        "high water live: late %0d overflow %0d gap %0d dup %0d header %0d length %0d down %0d",
        n_late,
        n_overflow,
        n_gap,
        n_dup,
        n_hdr_err,
        n_len_err,
        n_link_down
        ));
  endtask

  // The port starts 3,000 cycles after a second source that delivers a group every 136
  // cycles from the activation. The port is presumed up and waits, so nothing is late.
  task automatic test_startup();
    localparam int STARTUP_SKEW = 3000;
    longint t0;
    $display("test_startup");
    restart();
    @(negedge clk);
    cfg_activate = 1'b1;
    t0 = cycle;
    @(negedge clk);
    cfg_activate = 1'b0;
    auto_mode = 1'b1;
    fork
      begin
        idle_cycles(STARTUP_SKEW);
        send_frame(START_TS);
        send_frame(START_TS + T);
      end
      begin
        forever begin
          int q;
          q = group_index(ptr_ts, int'(ptr_group));
          other_have = (q < 2 * GROUPS) && ((cycle - t0) >= 64'd136 * longint'(q) + 64'd136);
          other_wait = (q < 2 * GROUPS) && !other_have;
          if ((cycle - t0 == 1000) || (cycle - t0 == 2900)) begin
            check(stg_wait && !stg_have && !stg_past && ing_up && (rounds == 0), $sformatf(
                  "startup: waits before its first header at %0d (wait %b rounds %0d)",
                  cycle - t0,
                  stg_wait,
                  rounds
                  ));
          end
          @(negedge clk);
        end
      end
    join_any
    disable fork;
    wait_rounds_idle(600);
    other_have = 1'b0;
    other_wait = 1'b0;
    expect_full(START_TS, 0, GROUPS - 1, "startup frame 0");
    expect_full(START_TS + T, 0, GROUPS - 1, "startup frame 1");
    check((n_late == 0) && (n_overflow == 0) && (n_link_down == 0), $sformatf(
          "startup: late %0d overflow %0d down %0d", n_late, n_overflow, n_link_down));
  endtask

  // A port that never starts goes down exactly the link timeout after reset release and after
  // an activation, and a stopped configuration reports nothing.
  task automatic test_never_up();
    longint mark;
    $display("test_never_up");
    restart(`EUF_SRC_FULL, LTO_SHORT);
    idle_cycles(LTO_SHORT - 10);
    check(ing_up && stg_wait && (n_link_down == 0), "never up: waits after reset release");
    idle_cycles(20);
    check((n_link_down == 1) && !ing_up && !stg_wait && !stg_have, "never up: down after reset");
    check(down_cycle - reset_last_cycle == longint'(LTO_SHORT) + 64'd1, $sformatf(
          "never up: down %0d cycles after reset release", down_cycle - reset_last_cycle));

    @(negedge clk);
    cfg_activate = 1'b1;
    mark = cycle;
    @(negedge clk);
    cfg_activate = 1'b0;
    check(ing_up && stg_wait && !stg_have, "never up: presumed up again after an activation");
    idle_cycles(LTO_SHORT - 10);
    check(ing_up && (n_link_down == 1), "never up: still up before the timeout");
    idle_cycles(20);
    check((n_link_down == 2) && !ing_up && !stg_wait, "never up: down again");
    check(down_cycle - mark == longint'(LTO_SHORT) + 64'd1, $sformatf(
          "never up: down %0d cycles after the activation", down_cycle - mark));

    // stopped: presumed up but silent, and the timer does not run
    act_cfg[`EUF_CFG_RUN_BIT] = 1'b0;
    @(negedge clk);
    cfg_activate = 1'b1;
    @(negedge clk);
    cfg_activate = 1'b0;
    check(ing_up && !stg_wait && !stg_have && !stg_near && !stg_past,
          "never up: stopped configuration reports nothing");
    idle_cycles(2 * LTO_SHORT);
    check(ing_up && (n_link_down == 2), "never up: no link loss while stopped");
  endtask

  // Frame F ends without tlast and frame F + T follows at once. Its header ends the skip.
  task automatic test_long_next();
    $display("test_long_next");
    restart();
    auto_mode = 1'b1;
    send_frame(START_TS, -1, 0, 1'b1);
    send_frame(START_TS + T);
    wait_rounds_idle(800);
    check(n_len_err == 1, $sformatf("long next: %0d length errors", n_len_err));
    check((n_hdr_err == 0) && (n_dup == 0) && (n_gap == 0) && (n_late == 0),
          "long next: no other events");
    expect_full(START_TS, 0, GROUPS - 1, "long next frame F");
    expect_full(START_TS + T, 0, GROUPS - 1, "long next frame F + T");
  endtask

  // A port that has finished a group or a frame no longer expects it, and the pointer moves on
  // without waiting for its next beat. No cycle may let the pointer pass a group that the port
  // is still writing (n_pass_open, counted while watch_open is set).
  bit watch_open = 1'b0;
  int n_pass_open = 0;

  always @(posedge clk) begin
    if (rst_n && watch_open && !stg_wait && !stg_have && (stg_near || stg_past)) n_pass_open++;
  end

  task automatic test_stream_end();
    $display("test_stream_end");

    // one group written whole, then silence
    restart();
    watch_open = 1'b1;
    put_beat(header_value(START_TS, TILE, CBLK), 1'b0);
    send_part(START_TS, 0, 128);
    settle();
    watch_open = 1'b0;
    check(n_pass_open == 0, $sformatf(
          "stream end: %0d cycles would pass the group being written", n_pass_open));
    check(stg_have && stg_past && !stg_wait, "stream end: group held, stream past it");
    ptr_group = 9'd1;
    @(negedge clk);
    check(stg_wait && stg_near && !stg_past && !stg_have, "stream end: waits for the next group");

    // the last group sent overflows
    restart();
    obey_force = 1'b0;
    put_beat(header_value(START_TS, TILE, CBLK), 1'b0);
    send_part(START_TS, 0, (SLOTS + 1) * 128);
    settle();
    check(n_overflow == 1, $sformatf("stream end: %0d overflows", n_overflow));
    auto_mode = 1'b1;
    wait_rounds_idle(SLOTS * 140 + 400);
    check(
        (rounds == SLOTS) && (skips == 1) && (ptr_ts == START_TS)
          && (int'(ptr_group) == SLOTS + 1) && stg_wait && !stg_past,
        $sformatf(
        "stream end: dropped last group stepped over (rounds %0d skips %0d ptr %h/%0d)",
        rounds,
        skips,
        ptr_ts,
        ptr_group
        ));

    // a whole frame whose later groups overflow
    restart();
    obey_force = 1'b0;
    send_frame(START_TS);
    settle();
    auto_mode = 1'b1;
    wait_rounds_idle(SLOTS * 140 + 1000);
    check(
        (rounds == SLOTS) && (skips == GROUPS - SLOTS) && (ptr_ts == START_TS + T)
          && (ptr_group == '0) && stg_wait,
        $sformatf(
        "stream end: ended frame passed (rounds %0d skips %0d ptr %h/%0d)",
        rounds,
        skips,
        ptr_ts,
        ptr_group
        ));

    // a short frame ending in group 7
    restart();
    auto_mode = 1'b1;
    send_frame(START_TS, 7 * 128 + 1);
    wait_rounds_idle(1000);
    expect_full(START_TS, 0, 6, "stream end short frame head");
    check(
        (n_len_err == 1) && (rounds == 7) && (skips == GROUPS - 7) && (ptr_ts == START_TS + T)
          && (ptr_group == '0) && stg_wait,
        $sformatf(
        "stream end: short frame passed (len %0d rounds %0d skips %0d ptr %h/%0d)",
        n_len_err,
        rounds,
        skips,
        ptr_ts,
        ptr_group
        ));

    // a short frame, then frames of a commit that leaves the port out
    restart();
    pend_cfg   = make_cfg(1'b1, `EUF_SRC_QUARTER, START_TS + T);
    cfg_shadow = pend_cfg;
    pend_armed = 1'b1;
    auto_mode  = 1'b1;
    send_frame(START_TS, 3 * 128 + 10);
    send_frame(START_TS + T);
    send_frame(START_TS + 2 * T);
    wait_rounds_idle(600);
    check(
        (rounds == 3) && (ptr_ts == START_TS + T) && (ptr_group == '0) && !stg_wait
          && !stg_past && !stg_near && !stg_have && (n_hdr_err == 0),
        $sformatf(
        "stream end: dropped source passed its short frame (rounds %0d ptr %h/%0d)",
        rounds,
        ptr_ts,
        ptr_group
        ));
  endtask

  // Data beats first to first + count - 1 of frame ts, without the header and without tlast.
  task automatic send_part(input logic [63:0] ts, input int first, input int count);
    for (int i = first; i < first + count; i++) begin
      put_beat(beat_value(ts, i / 8, i % 8), 1'b0);
      data_beats_sent++;
    end
  endtask

  // The view bypass tests fill every slot with groups 0 to SLOTS - 1 of one frame and then
  // send group SLOTS, whose announcement looks up slot 0 in the cycle of the update under test.
  task automatic fill_slots();
    restart();
    put_beat(header_value(START_TS, TILE, CBLK), 1'b0);
    send_part(START_TS, 0, SLOTS * 128);
    idle_cycles(40);
    check(slot0_state == 2'd2, "view: slot 0 closed before the test");
    hook_group = SLOTS;
  endtask

  // A round start for group 0, with its first read, in the cycle of the lookup: the view sees
  // the slot releasing, the read finds it open, and group SLOTS refills the slot after read 0.
  task automatic test_view_start();
    $display("test_view_start");
    fill_slots();
    hook_kind = HOOK_START_READ;
    send_part(START_TS, SLOTS * 128, 128);
    idle_cycles(200);
    check(n_view_start == 1, $sformatf("view start: %0d starts at the lookup", n_view_start));
    check(n_lookup_start == 1, $sformatf("view start: %0d reads at the start", n_lookup_start));
    check((n_refill == 1) && (n_overflow == 0), $sformatf(
          "view start: refill %0d overflow %0d", n_refill, n_overflow));
    wait_rounds_idle(400);
    expect_full(START_TS, 0, 0, "view start group 0");
  endtask

  // The release of group 0 ends in the cycle of the lookup, so group SLOTS takes the empty slot.
  task automatic test_view_end();
    $display("test_view_end");
    fill_slots();
    hold_end = 1'b1;
    manual_start();
    while (next_read < 16) @(negedge clk);
    idle_cycles(8);
    check(u_stg.rel_act_reg, "view end: release still open");
    hook_kind = HOOK_END;
    send_part(START_TS, SLOTS * 128, 128);
    idle_cycles(40);
    check(n_view_end == 1, $sformatf("view end: %0d release ends at the lookup", n_view_end));
    check(hook_taken && (n_overflow == 0) && (n_refill == 0), $sformatf(
          "view end: taken %0d overflow %0d refill %0d", hook_taken, n_overflow, n_refill));
    check(slot0_state == 2'd2, "view end: slot 0 holds the new group");
    expect_full(START_TS, 0, 0, "view end group 0");
  endtask

  // A pointer jump in the cycle of the lookup empties the slots. Group SLOTS was judged against
  // the old pointer, so its first cell is ignored and slot 0 stays empty.
  task automatic test_view_flush();
    $display("test_view_flush");
    fill_slots();
    pend_cfg[`EUF_CFG_STS_LSB+:64] = START_TS + 64'h1_0000;
    halted = 1'b1;
    hook_kind = HOOK_FLUSH;
    send_part(START_TS, SLOTS * 128, 128);
    idle_cycles(40);
    check(n_view_flush == 1, $sformatf("view flush: %0d flushes at the lookup", n_view_flush));
    check(!hook_taken && (n_overflow == 0) && (u_stg.occupied == '0), $sformatf(
          "view flush: taken %0d overflow %0d occupied %h", hook_taken, n_overflow, u_stg.occupied
          ));
  endtask

  // The scrubber frees group 0 in the cycle of the lookup. The pointer passes group 0 as the
  // first beat of group SLOTS is driven, and that beat is timed to the scrubber: it is
  // announced three cycles later, when the free of slot 0 is two cycles behind the visit.
  task automatic test_view_scrub();
    $display("test_view_scrub");
    fill_slots();
    @(negedge clk);
    while (int'(stg_scrub) != SLOTS - 2) @(negedge clk);
    ptr_group = 9'd1;
    s_axis_tdata = beat_value(START_TS, SLOTS * 16, 0);
    s_axis_tlast = 1'b0;
    s_axis_tvalid = 1'b1;
    @(posedge clk);
    s_axis_tvalid <= 1'b0;
    pace_count = 1;
    send_part(START_TS, SLOTS * 128 + 1, 127);
    idle_cycles(40);
    check(n_view_scrub == 1, $sformatf("view scrub: %0d frees at the lookup", n_view_scrub));
    check(hook_taken && (n_late == 1) && (n_overflow == 0), $sformatf(
          "view scrub: taken %0d late %0d overflow %0d", hook_taken, n_late, n_overflow));
  endtask


  // A load 2**16 timestamps ahead with a group of the old position in flight: the writer part
  // way through group 0, or the first beat of group 1 judged in the cycle of the load. Nothing
  // of the old frame may be held afterwards, as its tag equals that of the new position.
  task automatic test_flush_flight(input int chan, input int beat);
    $display("test_flush_flight: channel %0d beat %0d", chan, beat);
    restart();
    pend_cfg[`EUF_CFG_STS_LSB+:64] = START_TS + 64'h1_0000;
    halted = 1'b1;
    hook_ts = START_TS;
    hook_chan = chan;
    hook_beat = beat;
    hook_stage = 0;
    hook_kind = HOOK_BEAT_FLUSH;
    put_beat(header_value(START_TS, TILE, CBLK), 1'b0);
    send_part(START_TS, 0, 8 * 16 * 3);
    idle_cycles(60);
    halted = 1'b0;
    check(hook_kind == HOOK_NONE, "flush flight: load made");
    check((u_stg.occupied == '0) && !stg_have && (n_overflow == 0), $sformatf(
          "flush flight: occupied %h have %b overflow %0d", u_stg.occupied, stg_have, n_overflow));
  endtask

  // After a halt the slots hold groups at or after the old pointer. A commit loads START_TS one
  // frame ahead, without a flush, in the cycle in which the first word of group 0 of that frame
  // reaches the staging. The old group in slot 0 is stale by then, so the new one takes it.
  task automatic test_load_stale();
    $display("test_load_stale");
    restart();
    send_frame(START_TS);
    idle_cycles(60);
    clear_counts();
    pend_cfg[`EUF_CFG_STS_LSB+:64] = START_TS + T;
    halted = 1'b1;
    hook_group = 0;
    hook_ts = START_TS + T;
    hook_chan = 0;
    hook_beat = 3;
    hook_stage = 1;
    hook_kind = HOOK_BEAT_LOAD;
    put_beat(header_value(START_TS + T, TILE, CBLK), 1'b0);
    send_part(START_TS + T, 0, 128);
    idle_cycles(60);
    halted = 1'b0;
    check(hook_kind == HOOK_NONE, "load stale: load made");
    check(hook_taken && (n_overflow == 0) && (n_load_first == 1), $sformatf(
          "load stale: taken %0d overflow %0d after-load firsts %0d",
          hook_taken,
          n_overflow,
          n_load_first
          ));
    check((slot0_state == 2'd2) && (slot0_tag == 16'(START_TS + T)),
          "load stale: slot 0 holds group 0 of the new frame");
  endtask

  // The port stops two beats into the first cell of an announced group, and an activation then
  // removes it from the sources. The staging must let its clock go.
  task automatic test_dead_wait();
    $display("test_dead_wait");
    restart();
    put_beat(header_value(START_TS, TILE, CBLK), 1'b0);
    send_part(START_TS, 0, 128 + 2);
    idle_cycles(10);
    check(u_stg.v_live_reg, "dead wait: waits for the first cell of group 1");
    act_cfg = make_cfg(1'b1, `EUF_SRC_QUARTER, START_TS);
    @(negedge clk);
    cfg_activate = 1'b1;
    @(negedge clk);
    cfg_activate = 1'b0;
    idle_cycles(60);
    check(!u_stg.v_live_reg && !busy, $sformatf(
          "dead wait: wait %b busy %b after the port left the sources", u_stg.v_live_reg, busy));
  endtask

  // A frame cut short in the second cell of group SLOTS, which uses slot 0, is followed at once
  // by the next frame, whose group 0 is announced for the same slot. The abort lands ahead of
  // the lookup, and group 0 takes the slot.
  task automatic test_abort_lookup();
    $display("test_abort_lookup");
    restart();
    auto_mode   = 1'b1;
    abort_cycle = -1;
    abort_gap   = -1;
    send_frame(START_TS, SLOTS * 128 + 12);
    send_frame(START_TS + T);
    wait_rounds_idle(800);
    check(abort_gap >= 2, $sformatf("abort lookup: abort %0d edges ahead of the lookup", abort_gap
          ));
    check((n_len_err == 1) && (n_overflow == 0), $sformatf(
          "abort lookup: length errors %0d overflow %0d", n_len_err, n_overflow));
    expect_full(START_TS, 0, SLOTS - 1, "abort lookup frame F");
    expect_full(START_TS + T, 0, GROUPS - 1, "abort lookup frame F + T");
  endtask

  // A round for group 0 starts while the scrubber visits slot 0, with the start on its read, age
  // or free step. The pointer moves past group 0 at the start, so the scrubber must pass the
  // slot over, and the round must release the group whole without a late event.
  task automatic test_scrub_start(input int step);
    $display("test_scrub_start: step %0d", step);
    restart();
    put_beat(header_value(START_TS, TILE, CBLK), 1'b0);
    send_part(START_TS, 0, 2 * 128);
    idle_cycles(40);
    check(slot0_state == 2'd2, "scrub start: slot 0 closed");
    scrub_step = step;
    while (scrub_step >= 0) @(negedge clk);
    wait_rounds_idle(300);
    check(n_late == 0, $sformatf("scrub start %0d: %0d late", step, n_late));
    expect_full(START_TS, 0, 0, $sformatf("scrub start %0d group 0", step));
  endtask

  // The first cell of group SLOTS lands on the free edge of the scrubber's visit to slot 0,
  // whose group 0 the pointer has just passed. The take frees the old group and counts it
  // once. The delay from the last beat of the first cell to the staging is measured first.
  task automatic drive_beat(input logic [63:0] ts, input int index);
    @(negedge clk);
    s_axis_tdata  = beat_value(ts, index / 8, index % 8);
    s_axis_tlast  = 1'b0;
    s_axis_tvalid = 1'b1;
    @(negedge clk);
    s_axis_tvalid = 1'b0;
    data_beats_sent++;
  endtask

  task automatic test_scrub_take();
    int delay;
    int drive_scrub;
    $display("test_scrub_take");
    restart();
    put_beat(header_value(START_TS, TILE, CBLK), 1'b0);
    send_part(START_TS, 0, 3);
    idle_cycles(10);
    first_scrub = -1;
    drive_scrub = int'(stg_scrub);
    drive_beat(START_TS, 3);
    idle_cycles(10);
    delay = (first_scrub - drive_scrub + SLOTS) % SLOTS;

    fill_slots();
    send_part(START_TS, SLOTS * 128, 3);
    idle_cycles(10);
    while (int'(stg_scrub) != (2 - delay + 2 * SLOTS) % SLOTS) @(negedge clk);
    ptr_group = 9'd1;
    drive_beat(START_TS, SLOTS * 128 + 3);
    send_part(START_TS, SLOTS * 128 + 4, 124);
    idle_cycles(40);
    check(n_take_on_free == 1, $sformatf("scrub take: %0d takes on the free edge", n_take_on_free));
    check(free_take_state == 2'd1, $sformatf(
          "scrub take: slot state %0d after the take", free_take_state));
    check((n_late == 1) && (n_overflow == 0), $sformatf(
          "scrub take: late %0d overflow %0d", n_late, n_overflow));
    check((slot0_state == 2'd2) && (slot0_ghi == 9'(SLOTS) >> $clog2(SLOTS)),
          "scrub take: slot 0 holds group SLOTS");
  endtask

  // A pointer load with a borrow from the low 12 bits is small only when the high part moves
  // up by exactly one. Every other such load, far ahead or backward, empties the staging
  // without LATE events.
  task automatic jump_borrow_case(input logic [63:0] from_ts, input logic [63:0] to_ts,
                                  input string what);
    restart();
    ptr_ts = from_ts;
    put_beat(header_value(from_ts, TILE, CBLK), 1'b0);
    send_part(from_ts, 0, 2 * 128);
    idle_cycles(40);
    check(busy && stg_have, $sformatf("%s: holds groups before the load", what));
    pend_cfg[`EUF_CFG_STS_LSB+:64] = to_ts;
    halted = 1'b1;
    @(negedge clk);
    ptr_ts = to_ts;
    cfg_activate = 1'b1;
    @(negedge clk);
    cfg_activate = 1'b0;
    halted = 1'b0;
    @(negedge clk);
    check(!busy && !stg_have, $sformatf("%s: staging empty after the load", what));
    idle_cycles(100);
    check(!busy && (n_late == 0) && (n_overflow == 0), $sformatf(
          "%s: busy %0d late %0d overflow %0d after the load", what, busy, n_late, n_overflow));
  endtask

  task automatic test_jump_borrow();
    $display("test_jump_borrow");
    jump_borrow_case(START_TS + T, START_TS + 64'h3000, "jump high +3");
    jump_borrow_case(START_TS + 64'h1000 + T, START_TS, "jump high -1");
  endtask

  // A round start with half the reads made ends the release of group 0 and leaves slot 0 with
  // a partial map. Group SLOTS then takes slot 0 and must be stored with every cell.
  task automatic test_partial_map();
    $display("test_partial_map");
    restart();
    put_beat(header_value(START_TS, TILE, CBLK), 1'b0);
    send_part(START_TS, 0, 2 * 128);
    idle_cycles(40);
    read_skip = 16'hFF00;
    manual_start();
    read_skip = '0;
    while (run || (rounds != 1)) @(negedge clk);
    check(next_read == 8, $sformatf("partial map: %0d reads before the next start", next_read));
    begin_round();
    send_part(START_TS, 2 * 128, (SLOTS - 1) * 128);
    idle_cycles(40);
    check(u_stg.u_stg_chk.errors == 0, "partial map: staging checker clean after the take");
    auto_mode = 1'b1;
    wait_rounds_idle(SLOTS * 140 + 400);
    check(ones(round_hits[0]) == 8, $sformatf(
          "partial map: group 0 read %0d cells", ones(round_hits[0])));
    expect_full(START_TS, 1, SLOTS, "partial map groups");
  endtask

  // A reset of one cycle while every slot is held, with the pointer back at (0, 0) as the mode
  // unit leaves reset. The tags are in the upper half of the tag range, so the discarded groups
  // would be older than that pointer. Reset empties every slot, so no LATE event follows.
  task automatic test_reset_short();
    logic [63:0] ts;
    $display("test_reset_short");
    restart();
    ts = START_TS + 64'h8000;
    ptr_ts = ts;
    put_beat(header_value(ts, TILE, CBLK), 1'b0);
    send_part(ts, 0, SLOTS * 128);
    idle_cycles(40);
    check(busy && stg_have, "short reset: holds groups before the reset");
    n_late = 0;
    rst_n = 1'b0;
    ptr_ts = '0;
    ptr_group = '0;
    @(negedge clk);
    rst_n = 1'b1;
    idle_cycles(3 * SLOTS);
    check(!busy && (n_late == 0), $sformatf(
          "short reset: busy %0d late %0d after the reset", busy, n_late));
  endtask

  // The staging clock stops while the staging is empty, and the pointer moves on five groups.
  // One edge then meets a round start for the pointer's group, as the commit window does at an
  // idle tile. The start select comes from the mode unit's copy of the round's group, so it
  // names the round's slot although the staging missed the moves. The start must find
  // nothing. A frame then runs with the clock on the wake lines alone, paused after every
  // group until the staging has emptied, so the clock stops before every group.
  task automatic test_gated_wake();
    int edges;
    int busy_groups;
    $display("test_gated_wake");
    restart();
    gate_free = 1'b0;
    idle_cycles(8);
    check(!busy && !u_cg_stg.en_latch, "gated wake: staging empty and its clock off");
    repeat (5) begin
      @(negedge clk);
      advance_ptr();
    end
    idle_cycles(4);
    edges = n_stg_edges;
    n_stale_select = 0;
    n_starts = 0;
    rnd_ts = ptr_ts;
    rnd_group = ptr_group;
    rnd_start = 1'b1;
    wake_pulse = 1'b1;
    @(negedge clk);
    wake_pulse = 1'b0;
    idle_cycles(8);
    check((n_stg_edges == edges + 1) && (n_stale_select == 0), $sformatf(
          "gated wake: %0d edges, %0d stale selects", n_stg_edges - edges, n_stale_select));
    check((n_starts == 0) && !busy && (n_late == 0) && (n_overflow == 0), $sformatf(
          "gated wake: %0d starts, busy %0d, %0d late", n_starts, busy, n_late + n_overflow));

    ptr_ts <= START_TS + T;
    ptr_group <= '0;
    n_stg_off   = 0;
    busy_groups = 0;
    auto_mode   = 1'b1;
    put_beat(header_value(START_TS + T, TILE, CBLK), 1'b0);
    for (int g = 0; g < GROUPS; g++) begin
      send_part(START_TS + T, g * 128, (g == GROUPS - 1) ? 127 : 128);
      if (g == GROUPS - 1) begin
        put_beat(beat_value(START_TS + T, CHANNELS - 1, 7), 1'b1);
        data_beats_sent++;
      end
      idle_cycles(400);
      busy_groups += busy;
    end
    expect_full(START_TS + T, 0, GROUPS - 1, "gated wake frame");
    check(
        (n_starts == GROUPS) && (rounds == GROUPS) && (n_late == 0) && (n_overflow == 0), $sformatf(
        "gated wake frame: %0d starts, %0d rounds, %0d late", n_starts, rounds, n_late + n_overflow
        ));
    check((busy_groups == 0) && (n_stg_off > GROUPS * 100), $sformatf(
          "gated wake frame: busy after %0d groups, clock off %0d", busy_groups, n_stg_off));
  endtask

  // CASES RUN ALONE
  // Each of these runs on its own when named by +CASE, and not in the sequence of the main
  // block.

  // A link timeout of zero disables the timer. The port stays up and waiting for longer than
  // its idle count can hold, then takes a frame as the start of its stream.
  task automatic test_timer_off();
    $display("test_timer_off");
    restart(`EUF_SRC_FULL, 0);
    idle_cycles(70000);
    check(u_ing.idle_reg == 16'hFFFF, $sformatf(
          "timer off: idle count %h held at its top value", u_ing.idle_reg));
    check(ing_up && stg_wait && !stg_have && !stg_past && (n_link_down == 0),
          "timer off: no link loss, the port waits for q");
    auto_mode = 1'b1;
    send_frame(START_TS);
    idle_cycles(100);
    check(u_ing.idle_reg < 16'd200, $sformatf(
          "timer off: idle count restarted by the last beat (%0d)", u_ing.idle_reg));
    wait_rounds_idle(800);
    expect_full(START_TS, 0, GROUPS - 1, "timer off frame 0");
    check(
        (n_link_down == 0) && (n_hdr_err == 0) && (n_gap == 0) && (n_dup == 0) && (n_len_err == 0)
          && (n_late == 0) && (n_overflow == 0),
        "timer off: no events");
  endtask

  // A port without a stream gets a header-only frame for another port. The header error drops
  // it, and the port has still no stream, so beats without a sync word that follow are not
  // headers and raise no event, as after reset. The next valid header starts the stream.
  task automatic test_hunt_header();
    $display("test_hunt_header");
    restart();
    put_beat(header_value(START_TS, (TILE + 1) % 16, CBLK), 1'b1);
    settle();
    check((n_hdr_err == 1) && (u_ing.frame_state_reg == 2'd0), $sformatf(
          "hunt: header error (%0d), hunting for a sync word (state %0d)",
          n_hdr_err,
          u_ing.frame_state_reg
          ));
    for (int i = 0; i < 4; i++) put_beat(beat_value(START_TS, 0, i), i == 3);
    settle();
    check((n_hdr_err == 1) && (n_len_err == 0) && !u_ing.stream_reg,
          "hunt: beats without a sync word dropped quietly");
    auto_mode = 1'b1;
    send_frame(START_TS);
    wait_rounds_idle(800);
    expect_full(START_TS, 0, GROUPS - 1, "hunt frame 0");
    check(
        (n_hdr_err == 1) && (n_gap == 0) && (n_dup == 0) && (n_len_err == 0) && (n_late == 0)
          && (n_overflow == 0),
        "hunt: the next header starts the stream without an event");
  endtask

  // The round for group 0 makes no reads in its last eight slots, and group SLOTS refills
  // slot 0 behind the reads it makes. The next round starts once three cells are refilled and
  // while the refill is between cells, so the release ends with reads missing. The refilled cells stay in the slot, the rest of group SLOTS is dropped with one
  // OVERFLOW, and the round that ended the release is not disturbed.
  int n_end_lost = 0;
  logic [15:0] lost_kept = '0;

  always @(posedge clk) begin
    if (rst_n && u_stg.end_lost && u_stg.wr_refill_reg) begin
      n_end_lost++;
      lost_kept = u_stg.rf_valid_next;
    end
  end

  task automatic test_refill_lost();
    int r;
    int reads_made;
    int polls = 0;
    int refilled = 0;
    bit prefix;
    $display("test_refill_lost");
    fill_slots();
    n_end_lost = 0;
    read_skip  = 16'hFF00;
    manual_start();
    read_skip = '0;
    fork
      send_part(START_TS, SLOTS * 128, 128);
      begin
        // Polled rather than waited on, since the condition goes through a function.
        while ((polls < 400) && !(u_stg.wr_refill_reg && (refilled >= 3))) begin
          polls++;
          @(negedge clk);
          refilled = ones(u_stg.rf_valid_reg);
        end
        @(negedge clk);
        reads_made = next_read;
        check(u_stg.wr_act_reg && !u_stg.rf_closed_reg && (rounds == 1) && (reads_made < 8),
              $sformatf("refill lost: refill open with %0d reads made", reads_made));
        begin_round();
      end
    join
    idle_cycles(40);
    check(n_end_lost == 1, $sformatf("refill lost: %0d release ends with a refill open", n_end_lost
          ));
    check((n_overflow == 1) && (n_late == 0), $sformatf(
          "refill lost: overflow %0d late %0d", n_overflow, n_late));
    auto_mode = 1'b1;
    wait_rounds_idle(SLOTS * 140 + 400);
    check(ones(round_hits[0]) == reads_made, $sformatf(
          "refill lost: group 0 read %0d cells, %0d reads made", ones(round_hits[0]), reads_made));
    expect_full(START_TS, 1, SLOTS - 1, "refill lost groups");
    r = round_of(START_TS, SLOTS);
    prefix = (lost_kept != '0) && (((lost_kept + 1'b1) & lost_kept) == '0);
    check(prefix && (ones(lost_kept) <= reads_made), $sformatf(
          "refill lost: cells kept %h, %0d reads made", lost_kept, reads_made));
    check((r >= 0) && (round_hits[r] == lost_kept), $sformatf(
          "refill lost: group SLOTS hits %h, kept %h", (r < 0) ? 16'h0 : round_hits[r], lost_kept));
    check((n_overflow == 1) && (n_late == 0), $sformatf(
          "refill lost: overflow %0d late %0d at the end", n_overflow, n_late));
  endtask

  // Group SLOTS refills slot 0 behind the reads of group 0, and its frame ends early in the
  // fourth cell. The short frame drops the refilled cells with one LEN_ERR and no OVERFLOW,
  // group 0 is released whole, and slot 0 is empty once the release ends. The next frame is
  // then taken whole.
  int n_refill_drop = 0;

  always @(posedge clk) begin
    if (rst_n) n_refill_drop += u_stg.w_abort && u_stg.wr_refill_reg;
  end

  task automatic test_refill_abort();
    int r;
    $display("test_refill_abort");
    fill_slots();
    n_refill_drop = 0;
    manual_start();
    send_part(START_TS, SLOTS * 128, 3 * 8 + 4);
    put_beat(beat_value(START_TS, SLOTS * 16 + 3, 4), 1'b1);
    data_beats_sent++;
    idle_cycles(40);
    check((n_refill_drop == 1) && (n_refill == 1), $sformatf(
          "refill abort: %0d aborts of %0d refills", n_refill_drop, n_refill));
    check((n_len_err == 1) && (n_overflow == 0) && (n_late == 0), $sformatf(
          "refill abort: len %0d overflow %0d late %0d", n_len_err, n_overflow, n_late));
    while (u_stg.rel_act_reg) @(negedge clk);
    check(slot0_state == 2'd0, "refill abort: slot 0 empty after the release");
    auto_mode = 1'b1;
    while (int'(ptr_group) != SLOTS) @(negedge clk);
    send_frame(START_TS + T);
    wait_rounds_idle(800);
    expect_full(START_TS, 0, SLOTS - 1, "refill abort frame F");
    r = round_of(START_TS, SLOTS);
    check((r < 0) || (round_hits[r] == 0), "refill abort: cut group not held");
    expect_full(START_TS + T, 0, GROUPS - 1, "refill abort frame F + T");
    check((n_len_err == 1) && (n_overflow == 0) && (n_late == 0) && (n_hdr_err == 0), $sformatf(
          "refill abort: len %0d overflow %0d late %0d hdr %0d at the end",
          n_len_err,
          n_overflow,
          n_late,
          n_hdr_err
          ));
  endtask

  // The release of group 0 stays open after its 16 reads while group SLOTS refills slot 0
  // whole, and it ends in the cycle in which group 2 * SLOTS is announced for the same slot.
  // The slot then holds group SLOTS, at or after the pointer, so group 2 * SLOTS is dropped with
  // one OVERFLOW, as are groups SLOTS + 1 to 2 * SLOTS - 1 on their held slots.
  int n_view_end_keep = 0;

  always @(posedge clk) begin
    if (rst_n)
      n_view_end_keep += u_stg.u_slots.look_valid_reg && u_stg.u_slots.look_end_reg
        && u_stg.u_slots.look_keep_reg;
  end

  task automatic test_view_end_refill();
    $display("test_view_end_refill");
    fill_slots();
    n_view_end_keep = 0;
    hold_end = 1'b1;
    manual_start();
    send_part(START_TS, SLOTS * 128, 128);
    idle_cycles(40);
    check(u_stg.rel_act_reg && u_stg.rf_act_reg && u_stg.rf_closed_reg && (n_refill == 1),
          "view end refill: release open, refill complete");
    if (2 * SLOTS < GROUPS) begin
      hook_group = 2 * SLOTS;
      hook_kind  = HOOK_END;
      send_part(START_TS, (SLOTS + 1) * 128, SLOTS * 128);
    end else begin
      send_part(START_TS, (SLOTS + 1) * 128, (GROUPS - SLOTS - 1) * 128 - 1);
      put_beat(beat_value(START_TS, CHANNELS - 1, 7), 1'b1);
      data_beats_sent++;
      hook_group = 0;
      hook_kind  = HOOK_END;
      put_beat(header_value(START_TS + T, TILE, CBLK), 1'b0);
      send_part(START_TS + T, 0, 128);
    end
    idle_cycles(40);
    check((n_view_end == 1) && (n_view_end_keep == 1), $sformatf(
          "view end refill: %0d release ends at the lookup, %0d with the refill kept",
          n_view_end,
          n_view_end_keep
          ));
    check((n_overflow == SLOTS) && (n_late == 0), $sformatf(
          "view end refill: overflow %0d late %0d", n_overflow, n_late));
    hold_end  = 1'b0;
    auto_mode = 1'b1;
    wait_rounds_idle(SLOTS * 140 + 400);
    expect_full(START_TS, 0, SLOTS, "view end refill groups");
    check(round_of(START_TS, SLOTS + 1) < 0, "view end refill: dropped group gets no round");
    check((n_overflow == SLOTS) && (n_late == 0), $sformatf(
          "view end refill: overflow %0d late %0d at the end", n_overflow, n_late));
  endtask

  // POINTER MOVES AND ARRIVALS IN THE CYCLE AFTER
  // An arrival is judged against the pointer in force in its own cycle. These cases land a
  // first beat (at the ingress) or a first cell (at the staging) in the cycle right after a
  // pointer load, step or frame jump, and count what happened in that cycle from signals of
  // the bench and the unit ports, so that they run the same on any version of the unit.
  logic [63:0] gap_ptr_ts_prev;
  logic [8:0] gap_ptr_group_prev;
  int n_gap_beat = 0;  // first beats checked in the cycle after a pointer move
  int n_gap_first = 0;  // first cells on a held slot in the cycle after a pointer move
  int n_gap_flush = 0;  // flush cycles
  int n_gap_jump_seen = 0;  // cycles with cfg_activate, and of them those judged as a jump
  int n_gap_jump = 0;
  wire gap_moved = (ptr_ts != gap_ptr_ts_prev) || (ptr_group != gap_ptr_group_prev);

  always @(posedge clk) begin
    gap_ptr_ts_prev <= ptr_ts;
    gap_ptr_group_prev <= ptr_group;
    if (rst_n) begin
      n_gap_beat += u_ing.group_first && gap_moved;
      n_gap_first += u_stg.w_first && u_stg.w_held && gap_moved;
      n_gap_flush += u_stg.flush;
      n_gap_jump_seen += cfg_activate;
      n_gap_jump += cfg_activate && u_stg.ptr_jump;
    end
  end

  task automatic clear_gap_counts();
    n_gap_beat = 0;
    n_gap_first = 0;
    n_gap_flush = 0;
    n_gap_jump_seen = 0;
    n_gap_jump = 0;
    hook_cycle = -1;
  endtask

  // Backward loads with the first beat of group g_first in the cycle after the load (the beat
  // sits in the first precheck stage at the load edge). The pointer stands at (from_ts,
  // from_group) and the stream runs in frame ts0 with the pending START_TS at to_ts, group 0.
  // The group is on time for the loaded pointer, so it must be kept and released whole,
  // whether or not the load empties the staging.
  task automatic gap_load_case(input logic [63:0] from_ts, input int from_group,
                               input logic [63:0] to_ts, input int g_first, input bit flushes,
                               input int late_before, input string what);
    $display("test_gap_load: %s", what);
    restart();
    clear_gap_counts();
    ptr_ts = from_ts;
    ptr_group = 9'(from_group);
    pend_cfg[`EUF_CFG_STS_LSB+:64] = to_ts;
    halted = 1'b1;
    hook_ts = START_TS;
    hook_chan = g_first * 16;
    hook_beat = 0;
    hook_stage = 0;
    hook_group = g_first;
    hook_kind = HOOK_BEAT_LOAD;
    fork
      send_frame(START_TS);
      begin
        while (hook_kind != HOOK_NONE) @(negedge clk);
        @(negedge clk);
        halted = 1'b0;
        check(n_gap_beat == 1, $sformatf(
              "%s: %0d first beats in the cycle after the load", what, n_gap_beat));
        check(n_gap_flush == (flushes ? 1 : 0), $sformatf(
              "%s: %0d flush cycles", what, n_gap_flush));
        check(n_late == late_before, $sformatf(
              "%s: %0d late before and at the load, %0d expected", what, n_late, late_before));
        auto_mode = 1'b1;
      end
    join
    wait_rounds_idle(SLOTS * 140 + 600);
    check(hook_taken, $sformatf("%s: group %0d taken by the staging", what, g_first));
    expect_full(START_TS, g_first, GROUPS - 1, what);
    check((n_late == late_before) && (n_overflow == 0), $sformatf(
          "%s: late %0d (expected %0d) overflow %0d at the end", what, n_late, late_before,
          n_overflow));
  endtask

  task automatic test_gap_backward();
    // From group 40 back to group 0 of the same frame, which is a backward move and empties the
    // staging. Groups 0 to 24 arrive while the pointer stands at group 40 and are late. Group 25
    // is on time for (ts0, 0).
    gap_load_case(START_TS, 40, START_TS, 25, 1'b1, 25, "backward load from group 40 to 0");
  endtask

  // A backward load within one frame onto a full staging. The pointer is halted at group g0 of
  // frame ts0, so the groups before it are late and groups g0 to g0 + SLOTS - 1 fill every slot.
  // The load to (ts0, 0) moves the pointer backward, so it empties the staging without an
  // event, and it falls in a phase 0 cycle, so the window decides on the barrier bits of the
  // load's own cycle. The stream is in the loaded frame past group 0, so the port reports NEAR
  // and PAST and the pointer steps through the frame. The last four groups of the frame,
  // which follow the load, and the next frame are on time and are released whole. The groups
  // held at the load are never released.
  task automatic test_gap_backward_full();
    int g0;
    int g_next;
    $display("test_gap_backward_full");
    restart();
    clear_gap_counts();
    g_next = GROUPS - 4;
    g0 = g_next - SLOTS;
    ptr_group = 9'(g0);
    pend_cfg[`EUF_CFG_STS_LSB+:64] = START_TS;
    halted = 1'b1;
    put_beat(header_value(START_TS, TILE, CBLK), 1'b0);
    send_part(START_TS, 0, g_next * 128);
    idle_cycles(40);
    check((n_late == g0) && (n_overflow == 0) && (u_stg.occupied == '1), $sformatf(
          "backward full: late %0d overflow %0d occupied %h before the load", n_late,
          n_overflow, u_stg.occupied));
    hook_kind = HOOK_PHASE_LOAD;
    while (hook_kind != HOOK_NONE) @(negedge clk);
    halted = 1'b0;
    auto_mode = 1'b1;
    @(negedge clk);
    check((n_gap_jump_seen == 1) && (n_gap_jump == 1) && (n_gap_flush == 1), $sformatf(
          "backward full: %0d activations, %0d judged a jump, %0d flushes", n_gap_jump_seen,
          n_gap_jump, n_gap_flush));
    fork
      begin
        send_part(START_TS, g_next * 128, 4 * 128 - 1);
        put_beat(beat_value(START_TS, CHANNELS - 1, 7), 1'b1);
        data_beats_sent++;
        send_frame(START_TS + T);
      end
      begin
        @(negedge clk);
        check(u_stg.occupied == '0, $sformatf(
              "backward full: occupied %h after the load", u_stg.occupied));
      end
    join
    wait_rounds_idle(SLOTS * 140 + 600);
    expect_full(START_TS, g_next, GROUPS - 1, "backward full, end of the frame");
    expect_full(START_TS + T, 0, GROUPS - 1, "backward full, next frame");
    for (int g = g0; g < g_next; g++) begin
      check(round_of(START_TS, g) < 0, $sformatf(
            "backward full: group %0d, held at the load, released in round %0d", g,
            round_of(START_TS, g)));
    end
    check((n_late == g0) && (n_overflow == 0), $sformatf(
          "backward full: late %0d (expected %0d) overflow %0d at the end", n_late, g0,
          n_overflow));
  endtask

  task automatic test_gap_backward_flush();
    // From (ts0, 0) back one frame: the staging is emptied, groups 0 to 2 with it and without
    // events. Group 3 is on time for (ts0 - T, 0) as for the old pointer.
    gap_load_case(START_TS, 0, START_TS - T, 3, 1'b1, 0, "backward load by a frame");
  endtask

  // Every slot holds groups 0 to SLOTS - 1, closed, and the pointer stands at group 0. The
  // pointer steps to group 1 at the edge before the first cell of group SLOTS reaches slot 0.
  // Group 0 is then older than the pointer, so group SLOTS takes the slot (LATE for group 0)
  // and is released whole.
  task automatic test_gap_step();
    $display("test_gap_step");
    fill_slots();
    clear_gap_counts();
    hook_ts = START_TS;
    hook_chan = SLOTS * 16;
    hook_beat = 3;
    hook_stage = 1;
    hook_kind = HOOK_BEAT_STEP;
    send_part(START_TS, SLOTS * 128, 128);
    idle_cycles(40);
    check(hook_kind == HOOK_NONE, "gap step: step made");
    check(n_gap_first == 1, $sformatf(
          "gap step: %0d first cells on a held slot in the cycle after the step", n_gap_first));
    check(hook_taken && (n_overflow == 0) && (n_late == 1), $sformatf(
          "gap step: group SLOTS taken %0d, overflow %0d, late %0d", hook_taken, n_overflow,
          n_late));
    auto_mode = 1'b1;
    wait_rounds_idle(SLOTS * 140 + 400);
    expect_full(START_TS, 1, SLOTS, "gap step groups");
    check(round_of(START_TS, 0) < 0, "gap step: group 0 never released");
    check((n_late == 1) && (n_overflow == 0), $sformatf(
          "gap step: late %0d overflow %0d at the end", n_late, n_overflow));
  endtask

  // The pointer stands at group GROUPS - SLOTS of frame ts0, so the earlier groups of that frame
  // are late and the later ones fill every slot. The next frame follows, and the pointer jumps
  // to (ts0 + T, 0) at the edge before the first cell of its group 0 reaches slot 0. The old
  // group there is then older than the pointer, so the new group takes the slot and the frame
  // is released whole. Every old group is counted late once.
  task automatic test_gap_jump();
    int g0;
    $display("test_gap_jump");
    restart();
    clear_gap_counts();
    g0 = GROUPS - SLOTS;
    ptr_group = 9'(g0);
    send_frame(START_TS);
    idle_cycles(40);
    check((n_late == g0) && (n_overflow == 0) && (u_stg.occupied == '1), $sformatf(
          "gap jump: late %0d overflow %0d occupied %h before the jump", n_late, n_overflow,
          u_stg.occupied));
    hook_ts = START_TS + T;
    hook_chan = 0;
    hook_beat = 3;
    hook_stage = 1;
    hook_group = 0;
    hook_taken = 1'b0;
    hook_kind = HOOK_BEAT_JUMP;
    fork
      send_frame(START_TS + T);
      begin
        while (hook_kind != HOOK_NONE) @(negedge clk);
        idle_cycles(8);
        check(n_gap_first == 1, $sformatf(
              "gap jump: %0d first cells on a held slot in the cycle after the jump",
              n_gap_first));
        check(hook_taken && (n_overflow == 0), $sformatf(
              "gap jump: group 0 of the next frame taken %0d, overflow %0d", hook_taken,
              n_overflow));
        auto_mode = 1'b1;
      end
    join
    wait_rounds_idle(SLOTS * 140 + 400);
    expect_full(START_TS + T, 0, GROUPS - 1, "gap jump next frame");
    check((n_late == GROUPS) && (n_overflow == 0), $sformatf(
          "gap jump: late %0d (expected %0d) overflow %0d at the end", n_late, GROUPS,
          n_overflow));
  endtask

  // The jump judgement with the staging clock off. The fabric is halted with START_TS 2**17
  // timestamps ahead, so the load would be a jump, and the staging clock stops. The pointer
  // then runs on to one frame short of START_TS while the clock is off, so the load becomes a
  // step of one frame. The first beat of group 0 of the START_TS frame falls in the load cycle
  // and is announced in the cycle after, the first cycle with the staging clocked. A stale
  // judgement would flush there and lose the group without an event.
  task automatic test_gap_gated_load();
    logic [63:0] sts;
    int edges;
    $display("test_gap_gated_load");
    restart();
    sts = START_TS + 64'h2_0000;
    pend_cfg[`EUF_CFG_STS_LSB+:64] = sts;
    halted = 1'b1;
    idle_cycles(8);
    gate_free = 1'b0;
    idle_cycles(8);
    check(!busy && !u_cg_stg.en_latch, "gated load: staging empty and its clock off");
    edges = n_stg_edges;
    ptr_ts = sts - T;
    ptr_group = '0;
    idle_cycles(8);
    clear_gap_counts();
    $display("  %0d staging edges while the pointer moved with the clock off",
             n_stg_edges - edges);
    hook_ts = sts;
    hook_chan = 0;
    hook_beat = 0;
    hook_stage = 1;
    hook_group = 0;
    hook_taken = 1'b0;
    hook_kind = HOOK_BEAT_LOAD;
    fork
      send_frame(sts);
      begin
        while (hook_kind != HOOK_NONE) @(negedge clk);
        @(negedge clk);
        halted = 1'b0;
        check((n_gap_jump_seen == 1) && (n_gap_jump == 0) && (n_gap_flush == 0), $sformatf(
              "gated load: %0d activations, %0d judged a jump, %0d flushes", n_gap_jump_seen,
              n_gap_jump, n_gap_flush));
        idle_cycles(8);
        check(hook_taken, "gated load: group 0 taken");
        auto_mode = 1'b1;
      end
    join
    wait_rounds_idle(SLOTS * 140 + 400);
    expect_full(sts, 0, GROUPS - 1, "gated load frame");
    check((n_late == 0) && (n_overflow == 0), $sformatf(
          "gated load: late %0d overflow %0d", n_late, n_overflow));
  endtask

  // A load 2**16 timestamps ahead flushes the staging in the cycle in which the first cell of
  // group SLOTS reaches slot 0, which holds group 0 of the same tag. The flush drops the arriving
  // group and the held one without an event, so neither counts OVERFLOW or LATE.
  task automatic test_gap_flush_first();
    $display("test_gap_flush_first");
    fill_slots();
    clear_gap_counts();
    pend_cfg[`EUF_CFG_STS_LSB+:64] = START_TS + 64'h1_0000;
    halted = 1'b1;
    hook_ts = START_TS;
    hook_chan = SLOTS * 16;
    hook_beat = 3;
    hook_stage = 1;
    hook_kind = HOOK_BEAT_FLUSH;
    send_part(START_TS, SLOTS * 128, 128);
    idle_cycles(40);
    halted = 1'b0;
    check(hook_kind == HOOK_NONE, "flush first: load made");
    check((n_gap_flush == 1) && (n_gap_first == 1), $sformatf(
          "flush first: %0d flushes, %0d first cells on a held slot in the flush cycle",
          n_gap_flush, n_gap_first));
    check((n_overflow == 0) && (n_late == 0) && (u_stg.occupied == '0) && !busy, $sformatf(
          "flush first: overflow %0d late %0d occupied %h busy %0d", n_overflow, n_late,
          u_stg.occupied, busy));
  endtask

  // Group 0 of frame F ends short right after its first word, and frame F + T follows with no
  // idle beat, so its group 0 is announced for the same slot as soon as the ingress allows:
  // after the tlast beat and the header beat, three cycles after the take. The slot view must
  // never hold a take from the cycle of an announcement, and frame F + T is kept whole.
  longint take_cycle[$];
  longint announce_cycle[$];
  int n_look_take = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_stg.w_take) take_cycle.push_back(cycle);
      if (ing_nx_valid) announce_cycle.push_back(cycle);
      if (u_stg.u_slots.look_valid_reg && (u_stg.u_slots.look_take_reg !== 1'b0)) n_look_take++;
    end
  end

  task automatic test_take_next();
    longint distance;
    int r;
    $display("test_take_next");
    restart();
    take_cycle.delete();
    announce_cycle.delete();
    n_look_take = 0;
    auto_mode = 1'b1;
    send_frame(START_TS, 5);
    send_frame(START_TS + T);
    wait_rounds_idle(800);
    check((take_cycle.size() >= 2) && (announce_cycle.size() >= 2), $sformatf(
          "take next: %0d takes, %0d announcements", take_cycle.size(), announce_cycle.size()));
    if ((take_cycle.size() >= 2) && (announce_cycle.size() >= 2)) begin
      distance = announce_cycle[1] - take_cycle[0];
      $display("  take of slot 0 at cycle %0d, next announcement at %0d (%0d cycles later)",
               take_cycle[0], announce_cycle[1], distance);
      check(distance == 3, $sformatf(
            "take next: next announcement %0d cycles after the take, expected 3", distance));
      check(take_cycle[1] > announce_cycle[1],
            "take next: group 0 of F + T taken after its announcement");
    end
    check(n_look_take == 0, $sformatf("take next: view held a take in %0d cycles", n_look_take));
    check(u_ing.u_ing_chk.errors == 0, "take next: ingress checker clean");
    r = round_of(START_TS, 0);
    check((r < 0) || (round_hits[r] == 0), "take next: cut group not held");
    expect_full(START_TS + T, 0, GROUPS - 1, "take next frame F + T");
    check((n_len_err == 1) && (n_overflow == 0) && (n_late == 0) && (n_hdr_err == 0)
          && (n_gap == 0) && (n_dup == 0), $sformatf(
          "take next: len %0d overflow %0d late %0d hdr %0d gap %0d dup %0d",
          n_len_err, n_overflow, n_late, n_hdr_err, n_gap, n_dup));
  endtask

  // Read 0 of a released group against the first cell of the group arriving into its slot. The
  // round of group 0 starts d cycles before the first word of group SLOTS reaches the staging,
  // with read 0 requested in the cycle after the start as the injector does. Read 0 is made two
  // cycles after the start, so the first cell is refilled from d = 3 and dropped (OVERFLOW)
  // below it. The first word reaches the staging 4 cycles after the cell's fourth beat is
  // accepted at s_axis, which with back-to-back beats is the cycle of its last beat.
  localparam int READ0_MADE = 2;
  localparam int PORT_TO_STAGING = 4;
  localparam int READ0_LEAD = 3;  // beats from the hook beat to the cell's fourth beat
  bit r0_watch = 1'b0;
  longint r0_start, r0_req, r0_made, r0_word, r0_beat, r0_fourth;
  bit r0_refill, r0_drop;

  always @(posedge clk) begin
    if (rst_n && r0_watch) begin
      if (rnd_start && (r0_start < 0)) r0_start = cycle;
      if (rd_req && (r0_req < 0)) r0_req = cycle;
      if (u_stg.rq_release && (r0_made < 0)) r0_made = cycle;
      if (s_axis_tvalid && s_axis_tready && (r0_beat < 0)
          && (s_axis_tdata == beat_value(START_TS, SLOTS * 16, 7))) begin
        r0_beat = cycle;
      end
      if (s_axis_tvalid && s_axis_tready && (r0_fourth < 0)
          && (s_axis_tdata == beat_value(START_TS, SLOTS * 16, 3))) begin
        r0_fourth = cycle;
      end
      if (u_stg.w_head && (int'(u_stg.ing_wr_group) == SLOTS) && (r0_word < 0)) begin
        r0_word = cycle;
        r0_refill = u_stg.w_refill;
        r0_drop = u_stg.w_drop_first;
      end
    end
  end

  task automatic read0_case(input int d);
    int r;
    $display("  first word %0d cycles after the round start", d);
    fill_slots();
    r0_start = -1;
    r0_req = -1;
    r0_made = -1;
    r0_word = -1;
    r0_beat = -1;
    r0_fourth = -1;
    r0_refill = 1'b0;
    r0_drop = 1'b0;
    r0_watch = 1'b1;
    hook_ts = START_TS;
    hook_chan = SLOTS * 16;
    hook_beat = 3 - READ0_LEAD;
    hook_stage = 1;
    round_lead = READ0_LEAD - d;
    hook_kind = HOOK_BEAT_ROUND;
    send_part(START_TS, SLOTS * 128, 128);
    idle_cycles(200);
    r0_watch = 1'b0;
    $display("  round start %0d, read 0 requested %0d, made %0d", r0_start, r0_req, r0_made);
    $display("  beats 3 and 7 accepted %0d %0d, first word %0d", r0_fourth, r0_beat, r0_word);
    check((r0_start >= 0) && (r0_word - r0_start == d), $sformatf(
          "read 0 d=%0d: first word %0d cycles after the round start", d, r0_word - r0_start));
    check(r0_req == r0_start + 1, $sformatf(
          "read 0 d=%0d: read 0 requested %0d cycles after the round start", d, r0_req - r0_start));
    check(r0_made == r0_start + READ0_MADE, $sformatf(
          "read 0 d=%0d: read 0 made %0d cycles after the round start", d, r0_made - r0_start));
    check((r0_word - r0_fourth == PORT_TO_STAGING) && (r0_beat - r0_fourth == 4)
          && (r0_word == r0_beat), $sformatf(
          "read 0 d=%0d: first word %0d cycles after beat 3 and %0d after beat 7", d,
          r0_word - r0_fourth, r0_word - r0_beat));
    if (d > READ0_MADE) begin
      check(r0_refill && !r0_drop && (n_overflow == 0) && (n_late == 0), $sformatf(
            "read 0 d=%0d: refill %0d drop %0d overflow %0d late %0d", d, r0_refill, r0_drop,
            n_overflow, n_late));
    end else begin
      check(!r0_refill && r0_drop && (n_overflow == 1) && (n_late == 0), $sformatf(
            "read 0 d=%0d: refill %0d drop %0d overflow %0d late %0d", d, r0_refill, r0_drop,
            n_overflow, n_late));
    end
    auto_mode = 1'b1;
    wait_rounds_idle(SLOTS * 140 + 400);
    expect_full(START_TS, 0, SLOTS - 1, "read 0 old groups");
    r = round_of(START_TS, SLOTS);
    if (d > READ0_MADE) begin
      expect_full(START_TS, SLOTS, SLOTS, "read 0 refilled group");
    end else begin
      check((r < 0) || (round_hits[r] == '0), $sformatf(
            "read 0 d=%0d: dropped group SLOTS held no cell", d));
    end
  endtask

  // Boundary cycles and one on each side of them
  task automatic test_gap_read0();
    $display("test_gap_read0");
    for (int d = 0; d <= READ0_MADE + 1; d++) read0_case(d);
  endtask

  // RANDOM CLOCK GATING
  // The staging clock closes at random in every cycle in which its wake lines are low, with a
  // different share of open cycles in each part. A frame runs at full rate, a frame pauses
  // after every group so the staging empties and its clock closes while the pointer moves on,
  // a frame is skipped so the pointer jumps a frame while the staging is empty, the pointer
  // steps and jumps at the edge before a first cell, and the soak runs with a late second
  // source and a slow reader. Every read is checked for data, and the checks on the free clock
  // compare every start and first cell with the slot registers.
  task automatic gate_paused_frame(input logic [63:0] ts, input string what);
    put_beat(header_value(ts, TILE, CBLK), 1'b0);
    for (int g = 0; g < GROUPS; g++) begin
      send_part(ts, g * 128, (g == GROUPS - 1) ? 127 : 128);
      if (g == GROUPS - 1) begin
        put_beat(beat_value(ts, CHANNELS - 1, 7), 1'b1);
        data_beats_sent++;
      end
      idle_cycles($urandom_range(400));
    end
    wait_rounds_idle(SLOTS * 140 + 400);
    expect_full(ts, 0, GROUPS - 1, what);
  endtask

  task automatic test_gate_random();
    $display("test_gate_random");
    void'($urandom(GATE_SEED));
    gate_random = 1'b1;
    gate_check = 1'b1;

    // Full rate, gate open in half the idle cycles
    gate_odds = 2;
    test_normal();
    show_counts();

    // Paused groups and a skipped frame, gate open on wakes alone or once in 16 cycles
    for (int odds = 0; odds <= 16; odds += 16) begin
      $display("test_gate_random: paused frames, gate odds %0d", odds);
      restart();
      gate_odds = odds;
      auto_mode = 1'b1;
      gate_paused_frame(START_TS, "gate paused frame");
      gate_paused_frame(START_TS + 2 * T, "gate frame after a skipped frame");
      check((n_late == 0) && (n_overflow == 0) && (rounds == 2 * GROUPS), $sformatf(
            "gate paused frames: %0d rounds, late %0d overflow %0d", rounds, n_late, n_overflow));
      show_counts();
    end

    // Pointer steps, frame moves and round starts for groups that the staging does not hold,
    // all with the staging empty, then a frame for the pointer that they left
    for (int odds = 0; odds <= 8; odds += 8) begin
      $display("test_gate_random: moves with the staging empty, gate odds %0d", odds);
      restart();
      gate_odds = odds;
      idle_cycles(8);
      for (int k = 0; k < 48; k++) begin
        idle_cycles($urandom_range(12, 2));
        @(posedge clk);
        case ($urandom_range(2))
          0: advance_ptr();
          1: begin
            ptr_ts <= ptr_ts + T;
            ptr_group <= '0;
          end
          default: begin
            // The gate opens at the edge that takes the start in half the cases, one of the
            // patterns that a random gate allows, so that starts also meet the first edge after
            // a closed one.
            idle_cycles($urandom_range(20, 6));
            manual_start();
            wake_pulse = $urandom_range(1);
            @(negedge clk);
            wake_pulse = 1'b0;
          end
        endcase
      end
      wait_rounds_idle(400);
      @(posedge clk);
      ptr_ts <= ptr_ts + T;
      ptr_group <= '0;
      idle_cycles($urandom_range(12, 2));
      clear_counts();
      auto_mode = 1'b1;
      gate_paused_frame(ptr_ts, "gate frame after moves with the staging empty");
      check((n_late == 0) && (n_overflow == 0) && (rounds == GROUPS), $sformatf(
            "gate moves: %0d rounds, late %0d overflow %0d", rounds, n_late, n_overflow));
      show_counts();
    end

    // Pointer moves at the edge before a first cell
    gate_odds = 4;
    test_gap_step();
    show_counts();
    test_gap_jump();
    show_counts();

    // Soak
    gate_odds = 3;
    for (int i = 0; i < 2; i++) test_soak(i);
    show_counts();

    gate_check = 1'b0;
    gate_random = 1'b0;
    $display("  clock closed in %0d cycles, %0d pointer moves while closed", n_gate_closed,
             n_gate_closed_moves);
    $display("  %0d first cells on a held slot after a move, %0d starts at a reopened edge",
             n_gate_first_moved, n_gate_start_reopened);
    check((n_gate_closed > 1000) && (n_gate_closed_moves > 0) && (n_gate_start_reopened > 0),
          $sformatf("gate random: clock closed in %0d cycles, %0d moves while closed, %0d starts at a reopened edge",
                    n_gate_closed, n_gate_closed_moves, n_gate_start_reopened));
    check(n_gate_first_moved > 0, $sformatf(
          "gate random: %0d first cells on a held slot after a move", n_gate_first_moved));
  endtask

  task automatic run_case(input string name);
    case (name)
      "timer_off": test_timer_off();
      "hunt_header": test_hunt_header();
      "refill_lost": test_refill_lost();
      "refill_abort": test_refill_abort();
      "view_end_refill": test_view_end_refill();
      "gap_backward": test_gap_backward();
      "gap_backward_flush": test_gap_backward_flush();
      "gap_backward_full": test_gap_backward_full();
      "gap_step": test_gap_step();
      "gap_read0": test_gap_read0();
      "gap_jump": test_gap_jump();
      "gap_gated_load": test_gap_gated_load();
      "gap_flush_first": test_gap_flush_first();
      "take_next": test_take_next();
      "start_far_down": test_start_far_down();
      "start_high_water": test_start_high_water();
      "start_high_water_live": test_start_high_water_live();
      "gate_random": test_gate_random();
      default: check(1'b0, $sformatf("no case named %s", name));
    endcase
    show_counts();
  endtask

  // WATCHDOG
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $error("watchdog: %0d cycles", WATCHDOG);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

  // MAIN
  string case_name;

  initial begin
    act_cfg = make_cfg(1'b1, `EUF_SRC_FULL, START_TS);
    pend_cfg = act_cfg;
    cfg_shadow = act_cfg;
    pend_armed = 1'b0;
    ptr_ts = START_TS;
    ptr_group = '0;
    rnd_ts = '0;
    rnd_group = '0;
    rd_group = '0;
    rd_ts = '0;
    rd_cell = '0;
    if ($value$plusargs("CASE=%s", case_name)) begin
      run_case(case_name);
      check(rsp_errors == 0, $sformatf("%0d read response errors", rsp_errors));
      check(u_ing.u_ing_chk.errors == 0, "ingress checker clean");
      check(u_stg.u_stg_chk.errors == 0, "staging checker clean");
      $display("%0d passed, %0d failed", passed, failed);
      $finish;
    end
    test_normal();
    show_counts();
    test_skew();
    show_counts();
    // The skew window needs the full staging, so the reduced build skips it.
    if (SLOTS == 32) test_skew_window();
    else $display("test_skew_window skipped: %0d slots hold less than the window", SLOTS);
    show_counts();
    test_unsafe();
    show_counts();
    test_overflow();
    show_counts();
    test_late_stale();
    show_counts();
    test_stale_arrival();
    show_counts();
    test_jump();
    show_counts();
    test_near();
    show_counts();
    test_barrier();
    show_counts();
    test_sequence();
    show_counts();
    test_length();
    show_counts();
    test_link();
    show_counts();
    test_reset();
    show_counts();
    test_start_bits();
    show_counts();
    test_startup();
    show_counts();
    test_never_up();
    show_counts();
    test_long_next();
    show_counts();
    test_stream_end();
    show_counts();
    check((n_view_take > 0) && (n_view_close > 0), $sformatf(
          "view: %0d takes and %0d closes while held", n_view_take, n_view_close));
    test_view_start();
    show_counts();
    test_view_end();
    show_counts();
    test_view_flush();
    show_counts();
    test_view_scrub();
    show_counts();
    test_flush_flight(5, 3);
    show_counts();
    test_flush_flight(16, 0);
    show_counts();
    test_flush_flight(15, 7);
    show_counts();
    test_load_stale();
    show_counts();
    test_dead_wait();
    show_counts();
    test_abort_lookup();
    show_counts();
    for (int step = 0; step < 3; step++) test_scrub_start(step);
    show_counts();
    test_scrub_take();
    show_counts();
    test_jump_borrow();
    test_partial_map();
    test_reset_short();
    test_gated_wake();
    show_counts();
    void'($urandom(SOAK_SEED));
    for (int i = 0; i < 4; i++) test_soak(i);
    check(last_reads > 0, $sformatf("%0d last reads of a release checked", last_reads));
    check(rsp_errors == 0, $sformatf("%0d read response errors", rsp_errors));
    check(u_ing.u_ing_chk.errors == 0, "ingress checker clean");
    check(u_stg.u_stg_chk.errors == 0, "staging checker clean");
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
