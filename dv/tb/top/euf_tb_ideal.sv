`include "euf_defs.vh"

// Behavioural stand-in with the ports of euf_top, built only to self-test the testbench. It
// follows the block order and masking of the specification but none of its timing.
module euf_tb_ideal #(
    parameter int MESH_X = 4,
    parameter int MESH_Y = 4,
    parameter int STG_BYTES = 65536,
    parameter int FLIT_W = 256,
    localparam int P = MESH_X * MESH_Y
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             test_en,
    input  logic [P*128-1:0] s_axis_tdata,
    input  logic [    P-1:0] s_axis_tvalid,
    output logic [    P-1:0] s_axis_tready,
    input  logic [    P-1:0] s_axis_tlast,
    output logic [P*128-1:0] m_axis_tdata,
    output logic [    P-1:0] m_axis_tvalid,
    input  logic [    P-1:0] m_axis_tready,
    output logic [    P-1:0] m_axis_tlast,
    input  logic             s_apb_psel,
    input  logic             s_apb_penable,
    input  logic             s_apb_pwrite,
    input  logic [     15:0] s_apb_paddr,
    input  logic [     31:0] s_apb_pwdata,
    input  logic [      3:0] s_apb_pstrb,
    input  logic [      2:0] s_apb_pprot,
    output logic [     31:0] s_apb_prdata,
    output logic             s_apb_pready,
    output logic             s_apb_pslverr,
    output logic             irq
);

  // RESET PIPELINE
  logic [2:0] rst_pipe;
  logic       rst_q;
  always @(posedge clk) rst_pipe <= {rst_pipe[1:0], rst_n};
  assign rst_q = rst_pipe[2] & rst_n;
  assign s_axis_tready = {P{rst_pipe[0] & rst_pipe[1]}};
  assign irq = 1'b0;

  // REGISTERS
  logic [31:0] ctrl, drain, lto, status, rounds, skips;
  logic [63:0] sts;
  logic [31:0] act_ctrl;
  logic [63:0] act_sts;
  int          commit_timer;
  bit          running;
  longint unsigned ptr_ts;
  int          ptr_group;
  logic        apb_wait;

  always @(posedge clk) begin
    s_apb_pready <= 1'b0;
    s_apb_pslverr <= 1'b0;
    if (!rst_q) begin
      ctrl <= `EUF_CTRL_RST;
      act_ctrl <= `EUF_CTRL_RST;
      drain <= 96;
      lto <= 8192;
      sts <= '0;
      act_sts <= '0;
      status <= '0;
      commit_timer <= 0;
      apb_wait <= 1'b0;
    end else begin
      if (commit_timer > 0) begin
        commit_timer <= commit_timer - 1;
        if (commit_timer == 1) begin
          act_ctrl <= ctrl;
          act_sts <= sts;
          status <= 32'h1 << `EUF_ST_APPLIED_BIT;
        end
      end
      if (s_apb_psel && s_apb_penable && !s_apb_pready) begin
        apb_wait <= ~apb_wait;
        if (apb_wait) begin
          s_apb_pready <= 1'b1;
          s_apb_prdata <= '0;
          if (s_apb_pwrite) begin
            case (s_apb_paddr)
              `EUF_RA_CTRL: ctrl <= s_apb_pwdata;
              `EUF_RA_STS_LO: sts[31:0] <= s_apb_pwdata;
              `EUF_RA_STS_HI: sts[63:32] <= s_apb_pwdata;
              `EUF_RA_DRAIN: drain <= s_apb_pwdata;
              `EUF_RA_LTO: lto <= s_apb_pwdata;
              `EUF_RA_CMD: if (s_apb_pwdata[0]) begin
                commit_timer <= 20;
                status <= 32'h1;
              end
              default: s_apb_pslverr <= (s_apb_paddr < `EUF_RA_TILE_BASE);
            endcase
          end else begin
            case (s_apb_paddr)
              `EUF_RA_ID: s_apb_prdata <= `EUF_ID_VALUE;
              `EUF_RA_CTRL: s_apb_prdata <= ctrl;
              `EUF_RA_STS_LO: s_apb_prdata <= sts[31:0];
              `EUF_RA_STS_HI: s_apb_prdata <= sts[63:32];
              `EUF_RA_DRAIN: s_apb_prdata <= drain;
              `EUF_RA_LTO: s_apb_prdata <= lto;
              `EUF_RA_IRQ_STATUS: s_apb_prdata <= '0;
              `EUF_RA_STATUS: s_apb_prdata <= status | (32'(running) << `EUF_ST_RUNNING_BIT);
              `EUF_RA_ROUNDS: s_apb_prdata <= rounds;
              `EUF_RA_SKIPS: s_apb_prdata <= skips;
              `EUF_RA_ACTIVE: s_apb_prdata <= act_ctrl;
              default: s_apb_pslverr <= (s_apb_paddr < `EUF_RA_TILE_BASE);
            endcase
          end
        end
      end
    end
  end

  // INGRESS
  typedef bit [127:0] beat_t;
  beat_t           store[bit [83:0]];   // {port, ts, beat}
  int              fill[bit [79:0]];    // {port, ts, group} beats received
  bit              held[bit [79:0]];
  longint unsigned port_ts[P];
  int              port_beat[P];
  bit              port_in_frame[P];
  longint          port_last_beat[P];
  longint unsigned port_latest[P];
  bit              port_started[P];
  longint          cycle;
  longint          run_cycle;

  function automatic bit [79:0] gkey(int p, longint unsigned ts, int g);
    return {p[3:0], ts, g[11:0]};
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_q) begin
      for (int p = 0; p < P; p++) begin
        port_in_frame[p] = 1'b0;
        port_started[p] = 1'b0;
      end
      store.delete();
      fill.delete();
      held.delete();
    end else begin
      for (int p = 0; p < P; p++) begin
        if (s_axis_tvalid[p]) begin
          logic [127:0] d;
          d = s_axis_tdata[p*128+:128];
          port_last_beat[p] = cycle;
          if (!port_in_frame[p]) begin
            if (d[127:96] == 32'hE0FA_C75A && d[67:64] == p[3:0] &&
                (!port_started[p] || d[63:0] > port_latest[p])) begin
              port_in_frame[p] = 1'b1;
              port_ts[p] = d[63:0];
              port_beat[p] = 1;
              port_latest[p] = d[63:0];
              port_started[p] = 1'b1;
            end
          end else begin
            int g;
            g = (port_beat[p] - 1) / 128;
            store[{p[3:0], port_ts[p], 16'(port_beat[p])}] = d;
            if (!fill.exists(gkey(p, port_ts[p], g))) fill[gkey(p, port_ts[p], g)] = 0;
            fill[gkey(p, port_ts[p], g)]++;
            if (fill[gkey(p, port_ts[p], g)] == 128) held[gkey(p, port_ts[p], g)] = 1'b1;
            port_beat[p]++;
          end
          if (s_axis_tlast[p]) port_in_frame[p] = 1'b0;
        end
      end
    end
  end

  // RELEASE
  typedef struct {
    bit [127:0] data;
    bit         last;
  } out_t;
  out_t out_q[P][$];

  function automatic int t_of(bit fmt);
    return fmt ? 8 : 4;
  endfunction

  always @(posedge clk) begin
    if (!rst_q) begin
      running <= 1'b0;
      rounds <= '0;
      skips <= '0;
      for (int p = 0; p < P; p++) out_q[p].delete();
    end else if (!running) begin
      if (act_ctrl[0]) begin
        running <= 1'b1;
        run_cycle = cycle;
        ptr_ts = act_sts;
        ptr_group = 0;
      end
    end else begin
      int sources, egress, groups;
      bit [15:0] mask;
      bit waiting, later;
      bit fmt;
      fmt = act_ctrl[1];
      sources = P >> act_ctrl[3:2];
      egress = P >> act_ctrl[4];
      groups = act_ctrl[12:8] * 32;
      mask = '0;
      waiting = 1'b0;
      later = 1'b0;
      for (int s = 0; s < sources; s++) begin
        bit up;
        up = (cycle - (port_started[s] ? port_last_beat[s] : run_cycle)) < longint'(lto);
        mask[s] = held.exists(gkey(s, ptr_ts, ptr_group));
        if (up && !mask[s]) waiting = 1'b1;
        if (port_started[s] && (port_latest[s] > ptr_ts)) later = 1'b1;
      end
      if (mask != 0 && !waiting) begin
        for (int e = 0; e < egress; e++) begin
          for (int j = e; j < 16; j += egress) begin
            out_t o;
            int chan;
            chan = 16 * ptr_group + j;
            o.data = '0;
            o.data[63:0] = ptr_ts;
            o.data[76:64] = chan[12:0];
            o.data[95:80] = mask;
            o.data[96] = fmt;
            o.data[98:97] = act_ctrl[3:2];
            o.data[99] = act_ctrl[4];
            o.data[127:112] = 16'hEB0C;
            o.last = 1'b0;
            out_q[e].push_back(o);
            for (int t = 0; t < t_of(fmt); t++) begin
              for (int s = 0; s < sources; s++) begin
                for (int h = 0; h < (fmt ? 1 : 2); h++) begin
                  int b;
                  b = fmt ? 1 + 8 * chan + t : 1 + 8 * chan + 2 * t + h;
                  o.data = mask[s] ? store[{s[3:0], ptr_ts, 16'(b)}] : '0;
                  o.last = (t == t_of(fmt) - 1) && (s == sources - 1) && (h == (fmt ? 0 : 1));
                  out_q[e].push_back(o);
                end
              end
            end
          end
        end
        rounds <= rounds + 1;
      end
      if ((mask != 0 && !waiting) || (mask == 0 && later)) begin
        if (mask == 0) skips <= skips + 1;
        ptr_group = ptr_group + 1;
        if (ptr_group == groups) begin
          ptr_group = 0;
          ptr_ts = ptr_ts + longint'(t_of(fmt));
        end
      end
    end
  end

  // EGRESS
  always @(posedge clk) begin
    for (int p = 0; p < P; p++) begin
      if (!rst_q) begin
        m_axis_tvalid[p] <= 1'b0;
        m_axis_tlast[p] <= 1'b0;
      end else if (!m_axis_tvalid[p] || m_axis_tready[p]) begin
        if (out_q[p].size() > 0) begin
          out_t o;
          o = out_q[p].pop_front();
          m_axis_tdata[p*128+:128] <= o.data;
          m_axis_tlast[p] <= o.last;
          m_axis_tvalid[p] <= 1'b1;
        end else begin
          m_axis_tvalid[p] <= 1'b0;
        end
      end
    end
  end

endmodule
