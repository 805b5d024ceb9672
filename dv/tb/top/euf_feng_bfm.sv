module euf_feng_bfm #(
    parameter int PORT = 0
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         go,
    input  logic         abort,
    output logic [127:0] m_axis_tdata,
    output logic         m_axis_tvalid,
    input  logic         m_axis_tready,
    output logic         m_axis_tlast,
    output logic         done
);

  import euf_tb_pkg::*;

  int  rate_count;
  bit  dead;
  int  frames_sent;
  longint beats_sent;
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    m_axis_tdata  = '0;
    m_axis_tvalid = 1'b0;
    m_axis_tlast  = 1'b0;
    done = 1'b0;
    dead = 1'b0;
    rate_count = 0;
  end

  // CYCLE STEP
  task automatic step();
    @(posedge clk);
    rate_count = (rate_count == 16) ? 0 : rate_count + 1;
  endtask

  task automatic idle(int cycles);
    m_axis_tvalid <= 1'b0;
    m_axis_tlast  <= 1'b0;
    repeat (cycles) begin
      if (abort) return;
      step();
    end
  endtask

  // One beat, held until taken. The strict rate leaves one cycle in 17 idle. tvalid stays high
  // after the beat and is lowered only by an idle cycle, so a back-to-back beat never schedules
  // two updates of tvalid in one time step.
  task automatic beat(bit [127:0] data, bit last);
    while (!abort && ((port_strict_rate[PORT] && rate_count == 16) ||
                      (port_idle_pct[PORT] != 0 && ($urandom % 100) < port_idle_pct[PORT]))) begin
      m_axis_tvalid <= 1'b0;
      m_axis_tlast  <= 1'b0;
      step();
    end
    if (abort) return;
    m_axis_tdata  <= data;
    m_axis_tlast  <= last;
    m_axis_tvalid <= 1'b1;
    step();
    while (!(m_axis_tready === 1'b1) && !abort) step();
    beats_sent++;
    feng_last_beat_cycle[PORT] = cycle;
  endtask

  // One frame with its knobs: stall, length change and death.
  task automatic send_frame(frame_t f, longint unsigned ts, bit corrupt);
    bit [127:0] header;
    int length;
    int groups;
    length = 1 + 8 * f.channels + f.length_delta;
    groups = f.channels / 16;
    header = ingress_header(PORT, ts, f.fmt, f.channels);
    if (corrupt) header[f.flip_bit] = ~header[f.flip_bit];
    if (f.idle_pct >= 0) port_idle_pct[PORT] = f.idle_pct;
    if (f.idle_before > 0) idle(f.idle_before);
    for (int b = 0; b < length; b++) begin
      if (abort) return;
      if (f.action == FRAME_DIE && b == f.die_beat) begin
        dead = 1'b1;
        idle(1);
        return;
      end
      if (f.stall_group >= 0 && b == 1 + 128 * f.stall_group) idle(f.stall_cycles);
      if (b == 0) beat(header, length == 1);
      else if (b <= 8 * f.channels) beat(data_beat(PORT, ts, f.fmt, b), b == length - 1);
      else if (b == 8 * f.channels + 1 && port_noise_header[PORT] >= 0)
        beat(ingress_header(port_noise_header[PORT], ts + longint'(tsamples(f.fmt)), f.fmt,
                            f.channels), b == length - 1);
      else beat({$urandom, $urandom, $urandom, $urandom}, b == length - 1);
      if (!abort && b == 0) feng_header_cycle[PORT].push_back(feng_last_beat_cycle[PORT]);
      else if (!abort && b <= 8 * f.channels && b % 128 == 0)
        feng_group_cycle[PORT].push_back(feng_last_beat_cycle[PORT]);
    end
    frames_sent++;
  endtask

  task automatic run_plan();
    frame_t f;
    rate_count = 0;
    if (port_start_delay[PORT] > 0) idle(port_start_delay[PORT]);
    if (port_rate_restart[PORT]) rate_count = 0;
    for (int k = 0; k < plan[PORT].size(); k++) begin
      if (abort || dead) break;
      f = plan[PORT][k];
      case (f.action)
        FRAME_GAP: ;
        FRAME_DUPLICATE: begin
          send_frame(f, f.ts, 1'b0);
          send_frame(f, f.ts, 1'b0);
        end
        FRAME_BACKWARD: begin
          send_frame(f, f.back_ts, 1'b0);
          send_frame(f, f.ts, 1'b0);
        end
        FRAME_CORRUPT: send_frame(f, f.ts, 1'b1);
        default: send_frame(f, f.ts, 1'b0);
      endcase
    end
    m_axis_tvalid <= 1'b0;
    m_axis_tlast  <= 1'b0;
  endtask

  // PLAN RUNNER
  initial begin
    frames_sent = 0;
    beats_sent = 0;
    forever begin
      wait (go === 1'b1 && abort !== 1'b1);
      done = 1'b0;
      dead = 1'b0;
      run_plan();
      done = 1'b1;
      wait (go !== 1'b1 || abort === 1'b1);
      @(posedge clk);
    end
  end

endmodule
