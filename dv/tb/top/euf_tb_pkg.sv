package euf_tb_pkg;

  // CLOCK AND LIMITS
  localparam int ClkPeriodPs = 2353;
  localparam int MaxPorts = 16;
  localparam int BeatBits = 128;

  // FRAME ACTIONS
  typedef enum int {
    FRAME_NORMAL,
    FRAME_GAP,        // timestamp skipped, nothing sent
    FRAME_DUPLICATE,  // sent twice, the copy must be dropped
    FRAME_BACKWARD,   // an old frame is sent first, then this one
    FRAME_CORRUPT,    // one header bit flipped
    FRAME_DIE,        // port stops for good at die_beat
    FRAME_REFUSED     // sent unchanged, the fabric must drop it (far timestamp)
  } frame_action_e;

  // BACKPRESSURE PATTERNS
  typedef enum int {
    READY_ALWAYS,
    READY_RANDOM,
    READY_BURST,
    READY_LONG_STALL
  } ready_mode_e;

  typedef struct {
    longint unsigned ts;
    bit              fmt;
    int              channels;
    frame_action_e   action;
    int              flip_bit;      // FRAME_CORRUPT
    longint unsigned back_ts;       // FRAME_BACKWARD
    int              idle_before;   // idle cycles ahead of the header
    int              stall_group;   // stall ahead of this group, -1 for none
    int              stall_cycles;
    int              length_delta;  // beats removed (<0) or added (>0) at the end
    int              die_beat;      // FRAME_DIE: beats sent before the port stops
    int              idle_pct;      // port idle percent from this frame on, -1 keeps it
  } frame_t;

  // STIMULUS PLAN, one queue of frames per port
  frame_t          plan[MaxPorts][$];
  int              port_start_delay[MaxPorts];
  int              port_idle_pct[MaxPorts];  // extra random idle beats, percent
  bit              port_strict_rate[MaxPorts];  // 16 valid beats in every 17 cycles
  bit              port_rate_restart[MaxPorts];  // rate pattern starts after the start delay
  int              port_noise_header[MaxPorts];  // long frame noise opens with a header of this port

  // F-ENGINE RECORD, cycles of each header and of the last beat of each whole group sent
  longint          feng_header_cycle[MaxPorts][$];
  longint          feng_group_cycle[MaxPorts][$];
  longint          feng_last_beat_cycle[MaxPorts];

  // DATA SOURCE
  bit              use_file_data;
  longint unsigned data_seed;
  longint unsigned file_start_ts;
  int              file_frames;
  int              file_beats;  // beats per frame, header included
  bit [127:0]      file_data[int];  // port-major, then frame, then beat

  // RESULT TOTALS
  int              n_pass;
  int              n_fail;
  int              n_fail_printed;

  function automatic void check(bit ok, string what);
    if (ok) begin
      n_pass++;
    end else begin
      n_fail++;
      if (n_fail_printed < 50) begin
        $display("%0t FAIL %s", $time, what);
        n_fail_printed++;
      end
    end
  endfunction

  function automatic void note_fail(string what);
    check(1'b0, what);
  endfunction

  // Counters passed quietly, so only the failures are printed.
  function automatic void report_totals(string test);
    $display("TEST %s finished", test);
    $display("result: %0d passed, %0d failed", n_pass, n_fail);
  endfunction

  // SPECTRUM GENERATOR
  function automatic longint unsigned mix64(longint unsigned x);
    x = x + 64'h9E37_79B9_7F4A_7C15;
    x = (x ^ (x >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    x = (x ^ (x >> 27)) * 64'h94D0_49BB_1331_11EB;
    return x ^ (x >> 31);
  endfunction

  function automatic longint unsigned seed_of_name(string name);
    longint unsigned h;
    h = 64'hCBF2_9CE4_8422_2325;
    for (int i = 0; i < name.len(); i++) begin
      h = (h ^ longint'(name[i])) * 64'h0000_0100_0000_01B3;
    end
    return h;
  endfunction

  function automatic int tsamples(bit fmt);
    return fmt ? 8 : 4;
  endfunction

  function automatic bit [127:0] ingress_header(int port, longint unsigned ts, bit fmt,
                                                int channels);
    bit [127:0] h;
    h = '0;
    h[63:0] = ts;
    h[67:64] = port[3:0];
    h[68] = fmt;
    h[73:69] = 5'(channels / 512);
    h[127:96] = 32'hE0FA_C75A;
    return h;
  endfunction

  // RFI TONES
  // A tone replaces every component of every sample of one port's channel, in every frame, with
  // the same value, so that a test can aim a block's power at a threshold. Key {port, channel}.
  int              tone_amplitude[int];

  function automatic void rfi_tone(int port, int chan, int amplitude);
    tone_amplitude[port * 65536 + chan] = amplitude;
  endfunction

  function automatic void rfi_tone_clear();
    tone_amplitude.delete();
  endfunction

  // Component value of a tone, saturated to the format.
  function automatic int tone_component(bit fmt, int amplitude);
    int low, high;
    low = fmt ? -8 : -128;
    high = fmt ? 7 : 127;
    return (amplitude < low) ? low : ((amplitude > high) ? high : amplitude);
  endfunction

  function automatic bit [127:0] tone_beat(bit fmt, int amplitude);
    bit [127:0] v;
    int value;
    value = tone_component(fmt, amplitude);
    if (fmt) for (int k = 0; k < 32; k++) v[4*k+:4] = 4'(value);
    else for (int k = 0; k < 16; k++) v[8*k+:8] = 8'(value);
    return v;
  endfunction

  // Data beat b (1 .. 8N) of the frame (port, ts).
  function automatic bit [127:0] data_beat(int port, longint unsigned ts, bit fmt, int beat);
    longint unsigned key;
    int frame;
    if (tone_amplitude.num() != 0 && beat >= 1 &&
        tone_amplitude.exists(port * 65536 + (beat - 1) / 8))
      return tone_beat(fmt, tone_amplitude[port * 65536 + (beat - 1) / 8]);
    if (use_file_data) begin
      frame = int'((ts - file_start_ts) / longint'(tsamples(fmt)));
      if (ts < file_start_ts || frame >= file_frames || beat >= file_beats) return '0;
      if (!file_data.exists((port * file_frames + frame) * file_beats + beat)) return 'x;
      return file_data[(port * file_frames + frame) * file_beats + beat];
    end
    key = mix64(data_seed ^ (longint'(port) << 56) ^ (ts << 20) ^ longint'(beat));
    return {mix64(key ^ 64'h5555_AAAA_0F0F_F0F0), mix64(key)};
  endfunction

  function automatic frame_t normal_frame(longint unsigned ts, bit fmt, int channels);
    frame_t f;
    f.ts = ts;
    f.fmt = fmt;
    f.channels = channels;
    f.action = FRAME_NORMAL;
    f.flip_bit = 0;
    f.back_ts = 0;
    f.idle_before = 0;
    f.stall_group = -1;
    f.stall_cycles = 0;
    f.length_delta = 0;
    f.die_beat = -1;
    f.idle_pct = -1;
    return f;
  endfunction

  function automatic void clear_plan();
    for (int p = 0; p < MaxPorts; p++) begin
      plan[p].delete();
      port_start_delay[p] = 0;
      port_idle_pct[p] = 0;
      port_strict_rate[p] = 1'b1;
      port_rate_restart[p] = 1'b0;
      port_noise_header[p] = -1;
      feng_header_cycle[p].delete();
      feng_group_cycle[p].delete();
      feng_last_beat_cycle[p] = -1;
    end
  endfunction

  // Frames of one clean stream on ports 0 .. ports-1.
  function automatic void plan_streams(int ports, longint unsigned start_ts, int frames, bit fmt,
                                       int channels);
    for (int p = 0; p < ports; p++) begin
      for (int k = 0; k < frames; k++) begin
        plan[p].push_back(normal_frame(start_ts + longint'(k * tsamples(fmt)), fmt, channels));
      end
    end
  endfunction

  function automatic real gbps(longint beats, longint cycles);
    if (cycles == 0) return 0.0;
    return real'(beats) * 128.0 / (real'(cycles) * real'(ClkPeriodPs) / 1000.0);
  endfunction

endpackage
