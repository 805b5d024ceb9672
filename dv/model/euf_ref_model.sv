package euf_ref_model;

  import euf_tb_pkg::*;

  // CONFIGURATION IN FORCE
  typedef struct {
    int              ports;     // P
    bit              fmt;
    int              sources;   // S
    int              egress;    // E
    int              channels;  // N
    longint unsigned start_ts;
    bit              rq;
    bit              detect;
    bit              zero;
    bit              bf_en;      // beamformer selection of the configuration
    int              bf_stride;  // comb spacing 32 << stride
    int              bf_offset;
    int              bf_lo;
    int              bf_hi;
  } cfg_t;

  typedef struct {
    int              port;
    longint unsigned ts;
    int              chan;
    bit [15:0]       mask;
    cfg_t            cfg;
    bit [31:0]       rfi_entry;     // channel table entry that the block's decision used
    bit              rfi_detected;
    bit              rfi_flag;
    int              rfi_saturated;
    bit              bf;            // a beamformer block
  } block_t;

  // GROUPS HELD PER SOURCE
  // Key {port, ts, group}; a group is held when the port delivered it whole and in time.
  bit              held[bit [79:0]];
  longint unsigned last_ts[MaxPorts];
  bit              any_frame[MaxPorts];

  // EXPECTED BLOCKS PER EGRESS PORT
  block_t          expected[MaxPorts][$];
  int              skipped_groups;
  int              predicted_blocks;
  int              predicted_rounds;
  int              masked_cells[MaxPorts];  // per egress port, in predicted blocks
  int              sent_cells[MaxPorts];    // per source
  int              recv_cells[MaxPorts];    // per egress port

  // BEAMFORMER PORT
  // One block per round that carries a selected channel, in round order. bf_rounds counts those
  // rounds, each of which must end as one block on the port or one BF_DROPPED count. Every cell
  // of a selected channel forks once, at the first router where its XY path and the path to
  // BF_TILE part, and its copy adds the flit-hops of the branch from there.
  block_t          bf_expected[$];
  int              bf_rounds;
  int              bf_forks[MaxPorts];  // per tile
  longint          bf_branch_hops;
  localparam int   CellFlits = 5;  // head and four payload flits

  // POINTER LOAD
  // A commit on a halted fabric loads the pointer with (START_TS, 0). The groups from the
  // pointer at the halt up to START_TS make no round, no block and no skip, and each of them
  // that a source sent is lost there once, as a stale, late or overflowing group.
  bit              load_set;
  longint unsigned load_from_ts;
  int              load_from_group;
  longint unsigned load_to_ts;
  int              lost_groups[MaxPorts];  // per source, groups lost to the load

  // STREAMS IN THE NACK WINDOW
  // A port has a stream from the first header it accepts until it goes down or is reset, and
  // the stream stands at the timestamp of its last accepted header. A commit on an idle or
  // halted fabric is refused when some port's stream is more than one frame past START_TS. A
  // port that went down has no stream, so it refuses no load, however far back.
  bit              stream_on[MaxPorts];
  longint unsigned stream_ts[MaxPorts];
  bit              stream_fmt[MaxPorts];

  // The layout term reads the last stream position instead, the timestamp of the last header
  // that started, continued or resynchronised the stream. A resynchronising header outside the
  // window moves it although its frame is dropped, it stays while the port is down, and it
  // follows a stream that restarts behind it. A test calls stream_header for exactly those
  // headers.
  bit              position_on[MaxPorts];
  longint unsigned position_ts[MaxPorts];

  // The staging may still hold groups of every header that a port accepted since its staging
  // was last emptied (reset, or a pointer load backward or forward by LoadFlushTs or more), so
  // the layout term also reads the highest of those timestamps. It is what refuses a change
  // after a stream restarted behind, where the position has moved back but the groups of the
  // frame it had reached are still held.
  localparam longint unsigned LoadFlushTs = 4096;
  bit              high_on[MaxPorts];
  longint unsigned high_ts[MaxPorts];

  function automatic void stream_clear();
    for (int p = 0; p < MaxPorts; p++) begin
      stream_on[p] = 1'b0;
      stream_ts[p] = 0;
      stream_fmt[p] = 1'b0;
      position_on[p] = 1'b0;
      position_ts[p] = 0;
      high_on[p] = 1'b0;
      high_ts[p] = 0;
    end
  endfunction

  // A header that started, continued or resynchronised the stream. A resynchronising header
  // outside the window moves the position, but its frame is dropped (accepted clear), so the
  // staging holds nothing of it.
  function automatic void stream_header(int port, longint unsigned ts, bit fmt,
                                        bit accepted = 1'b1);
    stream_on[port] = 1'b1;
    stream_ts[port] = ts;
    stream_fmt[port] = fmt;
    position_on[port] = 1'b1;
    position_ts[port] = ts;
    if (accepted && (!high_on[port] || ts > high_ts[port])) begin
      high_on[port] = 1'b1;
      high_ts[port] = ts;
    end
  endfunction

  // Pointer load of an applied commit on an idle or halted fabric
  function automatic bit load_empties(longint unsigned from_ts, int from_group,
                                      longint unsigned to_ts);
    if (to_ts < from_ts || (to_ts == from_ts && from_group > 0)) return 1'b1;
    return to_ts - from_ts >= LoadFlushTs;
  endfunction

  // A port with a stream can still deliver the rest of its frame after the staging is emptied.
  function automatic void stream_load(longint unsigned from_ts, int from_group,
                                      longint unsigned to_ts);
    if (!load_empties(from_ts, from_group, to_ts)) return;
    for (int p = 0; p < MaxPorts; p++) begin
      high_on[p] = stream_on[p];
      high_ts[p] = position_ts[p];
    end
  endfunction

  // An active source port goes down link timeout + 2 cycles after its last beat, and never with
  // the timer off (0).
  function automatic void stream_silence(int port, longint cycles, int link_timeout);
    if (link_timeout != 0 && cycles >= longint'(link_timeout) + 2) stream_on[port] = 1'b0;
  endfunction

  function automatic bit idle_commit_refused(int ports, longint unsigned start_ts);
    for (int p = 0; p < ports; p++) begin
      if (stream_on[p] && stream_ts[p] > start_ts &&
          stream_ts[p] - start_ts > longint'(tsamples(stream_fmt[p])))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // Format, channel count or source count
  function automatic bit layout_changed(cfg_t from, cfg_t to);
    return from.fmt != to.fmt || from.channels != to.channels || from.sources != to.sources;
  endfunction

  // Ports whose last stream position is at or past START_TS, one bit each
  function automatic bit [MaxPorts-1:0] position_refusers(int ports, longint unsigned start_ts);
    bit [MaxPorts-1:0] ports_set;
    ports_set = '0;
    for (int p = 0; p < ports; p++) ports_set[p] = position_on[p] && position_ts[p] >= start_ts;
    return ports_set;
  endfunction

  // Ports that accepted a header at or past START_TS since their staging was last emptied
  function automatic bit [MaxPorts-1:0] staging_refusers(int ports, longint unsigned start_ts);
    bit [MaxPorts-1:0] ports_set;
    ports_set = '0;
    for (int p = 0; p < ports; p++) ports_set[p] = high_on[p] && high_ts[p] >= start_ts;
    return ports_set;
  endfunction

  function automatic bit [MaxPorts-1:0] layout_refusers(int ports, longint unsigned start_ts);
    return position_refusers(ports, start_ts) | staging_refusers(ports, start_ts);
  endfunction

  // Nack window of a commit from the active configuration to the next, with a valid schedule
  function automatic bit commit_refused(int ports, cfg_t active, cfg_t next, bit idle);
    if (layout_changed(active, next) && layout_refusers(ports, next.start_ts) != '0) return 1'b1;
    return idle && idle_commit_refused(ports, next.start_ts);
  endfunction

  // ROUND TIMING
  localparam int RoundCycles = 128;  // 16 slots of 8 cycles
  localparam int GroupCycles = 136;  // 128 ingress beats at 16 in every 17 cycles

  // RFI FLAGGING AND REQUANTIZATION
  // rfi_reset(): every tile's table at the default, expected counters zero
  // rfi_write(tile, index, value, setup_cycle, done_cycle): one table write, bench cycle count
  // exp_detected, exp_forced, exp_saturated, exp_flagged[tile], exp_flag_total: checked blocks
  // clear() calls rfi_reset(), so a test predicts before it writes the table. The bench's APB
  // monitor records every accepted RFI_ENTRY write, and a second record of one write is ignored.
  localparam bit [31:0] RfiDefault = 32'h0000_1000;
  localparam int RfiRqLimit = 7;
  localparam int RfiThrUnit = 64;

  typedef struct {
    bit [31:0] value;
    longint    setup;
    longint    done;
  } rfi_write_t;

  typedef bit [31:0] rfi_entry_q_t[$];

  rfi_write_t rfi_writes[int][$];  // key tile * 65536 + index, in order of completion
  int         exp_detected[MaxPorts];
  int         exp_forced[MaxPorts];
  int         exp_saturated[MaxPorts];
  int         exp_flagged[MaxPorts];
  int         exp_flag_total;
  int         rfi_ambiguous[MaxPorts];  // blocks whose candidate entries matched with other counts

  function automatic void rfi_reset();
    rfi_writes.delete();
    for (int t = 0; t < MaxPorts; t++) begin
      exp_detected[t] = 0;
      exp_forced[t] = 0;
      exp_saturated[t] = 0;
      exp_flagged[t] = 0;
      rfi_ambiguous[t] = 0;
    end
    exp_flag_total = 0;
  endfunction

  function automatic void rfi_write(int tile, int index, bit [31:0] value, longint setup_cycle,
                                    longint done_cycle);
    rfi_write_t w;
    int k;
    k = tile * 65536 + index;
    if (rfi_writes.exists(k)) begin
      for (int i = 0; i < rfi_writes[k].size(); i++) begin
        if (rfi_writes[k][i].value == value && rfi_writes[k][i].setup <= done_cycle &&
            setup_cycle <= rfi_writes[k][i].done)
          return;
      end
    end
    w.value = value;
    w.setup = setup_cycle;
    w.done = done_cycle;
    rfi_writes[k].push_back(w);
  endfunction

  // A write is open from its setup phase until its PREADY, so that a block released meanwhile
  // and checked before the write completes may already take the new value.
  localparam longint RfiOpen = 64'h7FFF_FFFF_FFFF_FFFF;

  function automatic void rfi_write_open(int tile, int index, bit [31:0] value,
                                         longint setup_cycle);
    rfi_write(tile, index, value, setup_cycle, RfiOpen);
  endfunction

  // Completion of the open write of that setup cycle, or its removal when it was refused.
  function automatic void rfi_write_close(int tile, int index, longint setup_cycle,
                                          longint done_cycle, bit accepted);
    int k;
    k = tile * 65536 + index;
    if (!rfi_writes.exists(k)) return;
    for (int i = rfi_writes[k].size() - 1; i >= 0; i--) begin
      if (rfi_writes[k][i].setup == setup_cycle && rfi_writes[k][i].done == RfiOpen) begin
        if (accepted) rfi_writes[k][i].done = done_cycle;
        else rfi_writes[k].delete(i);
        return;
      end
    end
  endfunction

  function automatic int rfi_table_size(int ports);
    return 16384 / ports;
  endfunction

  function automatic int rfi_index(cfg_t c, int chan);
    return chan / (c.ports / 2);
  endfunction

  // Entries that a release in rel_cycle may use: the value written before it, and while a write
  // is between its setup phase and its PREADY also the new value. Without an observed release
  // the latest value is taken.
  function automatic rfi_entry_q_t rfi_candidates(int tile, int index, longint rel_cycle,
                                                  bit release_known);
    rfi_entry_q_t list;
    bit [31:0] value;
    int k;
    value = RfiDefault;
    k = tile * 65536 + index;
    if (rfi_writes.exists(k)) begin
      for (int i = 0; i < rfi_writes[k].size(); i++) begin
        if (!release_known || rel_cycle >= rfi_writes[k][i].done) begin
          value = rfi_writes[k][i].value;
        end else begin
          if (rel_cycle >= rfi_writes[k][i].setup) list.push_back(rfi_writes[k][i].value);
          break;
        end
      end
    end
    list.push_front(value);
    return list;
  endfunction

  // Power of the present sources' samples, and the clipped components of their requantization
  // under a gain, in one pass over the block's ingress beats.
  function automatic void block_stats(block_t b, bit [15:0] gain, bit want_power, bit want_clips,
                                      output longint power, output int clips);
    bit [127:0] v;
    bit clipped;
    int x;
    power = 0;
    clips = 0;
    for (int s = 0; s < b.cfg.sources; s++) begin
      if (!b.mask[s]) continue;
      for (int k = 1; k <= 8; k++) begin
        v = data_beat(s, b.ts, b.cfg.fmt, 8 * b.chan + k);
        if (want_power && b.cfg.fmt) begin
          for (int i = 0; i < 32; i++) begin
            x = int'($signed(v[4*i+:4]));
            power += longint'(x * x);
          end
        end else if (want_power) begin
          for (int i = 0; i < 16; i++) begin
            x = int'($signed(v[8*i+:8]));
            power += longint'(x * x);
          end
        end
        if (want_clips) begin
          for (int i = 0; i < 16; i++) begin
            void'(requant(int'($signed(v[8*i+:8])), int'(gain), clipped));
            clips += clipped ? 1 : 0;
          end
        end
      end
    end
  endfunction

  function automatic longint block_power(block_t b);
    longint power;
    int clips;
    block_stats(b, 16'd0, 1'b1, 1'b0, power, clips);
    return power;
  endfunction

  function automatic longint power_of(cfg_t c, longint unsigned ts, int chan, bit [15:0] mask);
    block_t b;
    b.cfg = c;
    b.ts = ts;
    b.chan = chan;
    b.mask = mask;
    return block_power(b);
  endfunction

  // One component times the 4.12 gain, rounded half away from zero and clamped to +-7.
  function automatic int requant(int x, int gain, output bit clipped);
    longint product;
    longint magnitude;
    int y;
    product = longint'(x) * longint'(gain);
    magnitude = (product < 0) ? -product : product;
    y = int'((magnitude + 2048) >>> 12);
    if (product < 0) y = -y;
    clipped = (y > RfiRqLimit || y < -RfiRqLimit);
    return (y > RfiRqLimit) ? RfiRqLimit : ((y < -RfiRqLimit) ? -RfiRqLimit : y);
  endfunction

  // An 8+8 sample to its 4+4 form, real part in the low nibble.
  function automatic bit [7:0] requant_sample(bit [15:0] sample, bit [15:0] gain);
    bit clipped;
    int re, im;
    re = requant(int'($signed(sample[7:0])), int'(gain), clipped);
    im = requant(int'($signed(sample[15:8])), int'(gain), clipped);
    return {4'(im), 4'(re)};
  endfunction

  // Clipped components of a requantized block, zeroed or not.
  function automatic int block_saturated(block_t b, bit [15:0] gain);
    longint power;
    int clips;
    if (!b.cfg.rq) return 0;
    block_stats(b, gain, 1'b0, 1'b1, power, clips);
    return clips;
  endfunction

  // The block as it leaves under one table entry: flag, detection and clip count.
  function automatic block_t rfi_decided(block_t b, bit [31:0] entry);
    longint thr;
    longint power;
    int n;
    int clips;
    bit want_power;
    b.rfi_entry = entry;
    n = $countones(b.mask);
    thr = longint'(entry[30:16]);
    want_power = b.cfg.detect && thr != 0 && n != 0;
    power = 0;
    clips = 0;
    if (want_power || b.cfg.rq) block_stats(b, entry[15:0], want_power, b.cfg.rq, power, clips);
    b.rfi_detected = want_power && power >= thr * longint'(n) * RfiThrUnit;
    b.rfi_flag = b.rfi_detected || entry[31];
    b.rfi_saturated = clips;
    return b;
  endfunction

  function automatic void rfi_count(int tile, block_t b);
    if (b.rfi_detected) exp_detected[tile]++;
    else if (b.rfi_flag) exp_forced[tile]++;
    if (b.rfi_flag) begin
      exp_flagged[tile]++;
      exp_flag_total++;
    end
    exp_saturated[tile] += b.rfi_saturated;
  endfunction

  function automatic bit [79:0] key(int port, longint unsigned ts, int group);
    return {port[3:0], ts, group[11:0]};
  endfunction

  function automatic void clear();
    held.delete();
    for (int p = 0; p < MaxPorts; p++) begin
      expected[p].delete();
      any_frame[p] = 1'b0;
      last_ts[p] = 0;
    end
    skipped_groups = 0;
    load_set = 1'b0;
    predicted_blocks = 0;
    predicted_rounds = 0;
    for (int p = 0; p < MaxPorts; p++) begin
      masked_cells[p] = 0;
      sent_cells[p] = 0;
      recv_cells[p] = 0;
      lost_groups[p] = 0;
      bf_forks[p] = 0;
    end
    bf_expected.delete();
    bf_rounds = 0;
    bf_branch_hops = 0;
    stream_clear();
    rfi_reset();
  endfunction

  function automatic void pointer_load(longint unsigned from_ts, int from_group,
                                       longint unsigned to_ts);
    load_set = 1'b1;
    load_from_ts = from_ts;
    load_from_group = from_group;
    load_to_ts = to_ts;
  endfunction

  function automatic bit in_load(longint unsigned ts, int group);
    if (!load_set || ts >= load_to_ts) return 1'b0;
    return ts > load_from_ts || (ts == load_from_ts && group >= load_from_group);
  endfunction

  // Shortest round spacing: 16 slots, and at each egress port one beat per cycle for the
  // round's blocks (two blocks per group at E = P/2).
  function automatic int min_round_cycles(cfg_t c);
    int egress_cycles;
    egress_cycles = (16 / c.egress) * (1 + 8 * c.sources);
    return (egress_cycles > RoundCycles) ? egress_cycles : RoundCycles;
  endfunction

  // Cycles for rounds at the shortest spacing to work off a backlog of groups while the
  // F-engines keep delivering a group every 136 cycles.
  function automatic longint drain_cycles(cfg_t c, int backlog);
    int spacing;
    spacing = min_round_cycles(c);
    if (spacing >= GroupCycles) return -1;
    return longint'(backlog) * GroupCycles * spacing / (GroupCycles - spacing);
  endfunction

  function automatic void set_held(int port, longint unsigned ts, int group, bit value);
    if (value) held[key(port, ts, group)] = 1'b1;
    else if (held.exists(key(port, ts, group))) held.delete(key(port, ts, group));
    if (!any_frame[port] || ts > last_ts[port]) last_ts[port] = ts;
    any_frame[port] = 1'b1;
  endfunction

  function automatic bit is_held(int port, longint unsigned ts, int group);
    return held.exists(key(port, ts, group));
  endfunction

  function automatic int scode(cfg_t c);
    if (c.sources == c.ports) return 0;
    if (c.sources == c.ports / 2) return 1;
    return 2;
  endfunction

  function automatic int ecode(cfg_t c);
    return (c.egress == c.ports) ? 0 : 1;
  endfunction

  // SAMPLE MAPPING
  // Ingress: sample (antenna, pol, channel, time) of a port's frame to beat and bit position.
  function automatic void ingress_place(bit fmt, int ant, int pol, int chan, int t,
                                        output int beat, output int lsb);
    if (fmt == 1'b0) begin
      beat = 1 + 8 * chan + 2 * t + ant / 4;
      lsb  = 16 * ((ant % 4) * 2 + pol);
    end else begin
      beat = 1 + 8 * chan + t;
      lsb  = 8 * (ant * 2 + pol);
    end
  endfunction

  // Egress: sample of source s to egress port, block within the group, beat and bit position.
  function automatic void egress_place(cfg_t c, int s, int ant, int pol, int chan, int t,
                                       output int port, output int block, output int beat,
                                       output int lsb);
    int j;
    j = chan % 16;
    port = j % c.egress;
    block = j / c.egress;
    if (c.rq) begin
      beat = 1 + t * c.sources + s;
      lsb  = 8 * (ant * 2 + pol);
    end else if (c.fmt == 1'b0) begin
      beat = 1 + t * c.sources * 2 + s * 2 + ant / 4;
      lsb  = 16 * ((ant % 4) * 2 + pol);
    end else begin
      beat = 1 + t * c.sources + s;
      lsb  = 8 * (ant * 2 + pol);
    end
  endfunction

  // Inverse of egress_place for one lane of a data beat.
  function automatic void egress_lane(cfg_t c, int beat, int lane, output int s, output int ant,
                                      output int pol, output int t);
    int d;
    int r;
    d = beat - 1;
    if (c.rq) begin
      t = d / c.sources;
      s = d % c.sources;
      ant = lane / 2;
      pol = lane % 2;
    end else if (c.fmt == 1'b0) begin
      t = d / (2 * c.sources);
      r = d % (2 * c.sources);
      s = r / 2;
      ant = 4 * (r % 2) + lane / 2;
      pol = lane % 2;
    end else begin
      t = d / c.sources;
      s = d % c.sources;
      ant = lane / 2;
      pol = lane % 2;
    end
  endfunction

  function automatic int block_beats(cfg_t c);
    return c.rq ? 1 + 4 * c.sources : 1 + 8 * c.sources;
  endfunction

  function automatic bit [127:0] block_header(block_t b);
    bit [127:0] h;
    h = '0;
    h[63:0] = b.ts;
    h[76:64] = b.chan[12:0];
    h[95:80] = b.mask;
    h[96] = b.cfg.fmt | b.cfg.rq;
    h[98:97] = 2'(scode(b.cfg));
    h[99] = 1'(ecode(b.cfg));
    h[100] = b.rfi_flag;
    h[101] = b.cfg.rq;
    h[102] = b.bf;
    h[127:112] = 16'hEB0C;
    return h;
  endfunction

  // Beat d of a block, built sample by sample from the ingress frames.
  function automatic bit [127:0] block_beat(block_t b, int d);
    bit [127:0] v;
    bit [127:0] src;
    int lanes;
    int width;
    int s, ant, pol, t, ibeat, ilsb, eport, eblock, ebeat, elsb;
    int src_beat;  // ingress beat held in src
    if (d == 0) return block_header(b);
    v = '0;
    if (b.rfi_flag && b.cfg.zero) return v;
    width = (b.cfg.fmt || b.cfg.rq) ? 8 : 16;
    lanes = 128 / width;
    egress_lane(b.cfg, d, 0, s, ant, pol, t);
    if (!b.mask[s]) return v;
    src_beat = -1;
    for (int lane = 0; lane < lanes; lane++) begin
      egress_lane(b.cfg, d, lane, s, ant, pol, t);
      ingress_place(b.cfg.fmt, ant, pol, b.chan, t, ibeat, ilsb);
      if (ibeat != src_beat) begin
        src = data_beat(s, b.ts, b.cfg.fmt, ibeat);
        src_beat = ibeat;
      end
      egress_place(b.cfg, s, ant, pol, b.chan, t, eport, eblock, ebeat, elsb);
      if (b.cfg.rq) v[elsb+:8] = requant_sample(src[ilsb+:16], b.rfi_entry[15:0]);
      else if (width == 16) v[elsb+:16] = src[ilsb+:16];
      else v[elsb+:8] = src[ilsb+:8];
    end
    return v;
  endfunction

  // BEAMFORMER SELECTION
  function automatic int bf_spacing(cfg_t c);
    return 32 << c.bf_stride;
  endfunction

  function automatic bit bf_selected(cfg_t c, int chan);
    return c.bf_en && chan >= c.bf_lo && chan <= c.bf_hi && chan < c.channels &&
        (chan % bf_spacing(c)) == c.bf_offset;
  endfunction

  // Selected channel of group g, or -1. A comb of at least 32 channels puts at most one in a
  // group.
  function automatic int bf_channel(cfg_t c, int group);
    int chan;
    chan = 16 * group + (c.bf_offset % 16);
    return bf_selected(c, chan) ? chan : -1;
  endfunction

  function automatic int bf_tile(int ports);
    return (ports == 16) ? 5 : 1;
  endfunction

  function automatic int mesh_x(int ports);
    return (ports == 16) ? 4 : 2;
  endfunction

  function automatic int hop_distance(int ports, int a, int b);
    int dx, dy;
    dx = (a % mesh_x(ports)) - (b % mesh_x(ports));
    dy = (a / mesh_x(ports)) - (b / mesh_x(ports));
    return ((dx < 0) ? -dx : dx) + ((dy < 0) ? -dy : dy);
  endfunction

  // XY output at router `at` toward tile `to`: 0 to 3 the links, 4 the end of the path.
  function automatic int xy_output(int ports, int at, int to);
    int x, y, tx, ty;
    x = at % mesh_x(ports);
    y = at / mesh_x(ports);
    tx = to % mesh_x(ports);
    ty = to / mesh_x(ports);
    if (tx > x) return 1;
    if (tx < x) return 3;
    if (ty > y) return 2;
    if (ty < y) return 0;
    return 4;
  endfunction

  function automatic int xy_next(int ports, int at, int output_code);
    case (output_code)
      0: return at - mesh_x(ports);
      1: return at + 1;
      2: return at + mesh_x(ports);
      3: return at - 1;
      default: return at;
    endcase
  endfunction

  // Router at which a cell from tile src to tile dst forks toward the beamformer. The end of
  // the path at BF_TILE is the beamformer output, which differs from the local output.
  function automatic int bf_fork_tile(int ports, int src, int dst);
    int at, to_dst, to_bf;
    at = src;
    for (int step = 0; step < 2 * mesh_x(ports) + 2; step++) begin
      to_dst = xy_output(ports, at, dst);
      to_bf = xy_output(ports, at, bf_tile(ports));
      if (to_bf == 4) to_bf = 5;
      if (to_dst != to_bf) return at;
      at = xy_next(ports, at, to_dst);
    end
    return -1;
  endfunction

  function automatic void predict_bf(cfg_t c, longint unsigned ts, int group, bit [15:0] mask);
    block_t b;
    int chan;
    int fork_at;
    chan = bf_channel(c, group);
    if (chan < 0) return;
    b.port = -1;
    b.ts = ts;
    b.chan = chan;
    b.mask = mask;
    b.cfg = c;
    b.cfg.rq = 1'b0;
    b.cfg.detect = 1'b0;
    b.cfg.zero = 1'b0;
    b.rfi_entry = RfiDefault;
    b.rfi_detected = 1'b0;
    b.rfi_flag = 1'b0;
    b.rfi_saturated = 0;
    b.bf = 1'b1;
    bf_expected.push_back(b);
    bf_rounds++;
    for (int s = 0; s < c.sources; s++) begin
      if (!mask[s]) continue;
      fork_at = bf_fork_tile(c.ports, s, (chan % 16) % c.egress);
      bf_forks[fork_at]++;
      bf_branch_hops += longint'(CellFlits *
                                 (hop_distance(c.ports, fork_at, bf_tile(c.ports)) + 1));
    end
  endfunction

  // PREDICTION
  // Walks the pointer from (START_TS, 0) to the end of the last frame any source sent, and
  // stops short of stop_ts, where the next configuration takes over.
  function automatic void predict(cfg_t c, longint unsigned stop_ts = 64'hFFFF_FFFF_FFFF_FFFF);
    longint unsigned ts;
    longint unsigned end_ts;
    int groups;
    bit [15:0] mask;
    bit any;
    block_t b;
    groups = c.channels / 16;
    any = 1'b0;
    end_ts = c.start_ts;
    for (int p = 0; p < c.sources; p++) begin
      if (any_frame[p] && last_ts[p] > end_ts) end_ts = last_ts[p];
      any |= any_frame[p];
    end
    if (!any) return;
    ts = c.start_ts;
    while (ts <= end_ts && ts < stop_ts) begin
      for (int g = 0; g < groups; g++) begin
        if (in_load(ts, g)) begin
          for (int s = 0; s < c.sources; s++) lost_groups[s] += is_held(s, ts, g) ? 1 : 0;
          continue;
        end
        mask = '0;
        for (int s = 0; s < c.sources; s++) mask[s] = is_held(s, ts, g);
        if (mask == '0) begin
          skipped_groups++;
          continue;
        end
        predicted_rounds++;
        for (int s = 0; s < c.sources; s++) sent_cells[s] += mask[s] ? 16 : 0;
        for (int e = 0; e < c.egress; e++) begin
          for (int j = e; j < 16; j += c.egress) begin
            b.port = e;
            b.ts = ts;
            b.chan = 16 * g + j;
            b.mask = mask;
            b.cfg = c;
            b.rfi_entry = RfiDefault;
            b.rfi_detected = 1'b0;
            b.rfi_flag = 1'b0;
            b.rfi_saturated = 0;
            b.bf = 1'b0;
            expected[e].push_back(b);
            predicted_blocks++;
            for (int s = 0; s < c.sources; s++) begin
              masked_cells[e] += mask[s] ? 0 : 1;
              recv_cells[e] += mask[s] ? 1 : 0;
            end
          end
        end
        predict_bf(c, ts, g, mask);
      end
      ts += longint'(tsamples(c.fmt));
    end
  endfunction

  // A run of configurations, each in force from its START_TS up to the next one's.
  function automatic void predict_sequence(cfg_t list[$]);
    for (int i = 0; i < list.size(); i++) begin
      if (i + 1 < list.size()) predict(list[i], list[i+1].start_ts);
      else predict(list[i]);
    end
  endfunction

  // Held groups from the plan, by the ingress rules of the specification.
  function automatic void hold_from_plan(int ports);
    int groups;
    for (int p = 0; p < ports; p++) begin
      for (int k = 0; k < plan[p].size(); k++) begin
        frame_t f;
        f = plan[p][k];
        groups = f.channels / 16;
        case (f.action)
          FRAME_NORMAL, FRAME_DUPLICATE, FRAME_BACKWARD: begin
            // A short frame keeps the groups completed before its tlast beat. The group that
            // the tlast beat completes is dropped too.
            if (f.length_delta < 0) begin
              for (int g = 0; g < groups; g++) begin
                set_held(p, f.ts, g, (1 + 128 * (g + 1)) < (1 + 8 * f.channels + f.length_delta));
              end
            end else begin
              for (int g = 0; g < groups; g++) set_held(p, f.ts, g, 1'b1);
            end
          end
          FRAME_DIE: begin
            for (int g = 0; g < groups; g++) set_held(p, f.ts, g, (1 + 128 * (g + 1)) <= f.die_beat);
            break;
          end
          default: ;
        endcase
      end
    end
  endfunction

  // MAPPING SELF-CHECK
  // Every sample of a group lands on exactly one egress position, and the inverse agrees.
  function automatic int mapping_errors(cfg_t c);
    int errors;
    int hits[int];
    int port, block, beat, lsb, s2, ant2, pol2, t2;
    int width;
    int index;
    errors = 0;
    width = (c.fmt || c.rq) ? 8 : 16;
    for (int s = 0; s < c.sources; s++)
    for (int j = 0; j < 16; j++)
    for (int t = 0; t < tsamples(c.fmt); t++)
    for (int ant = 0; ant < 8; ant++)
    for (int pol = 0; pol < 2; pol++) begin
      egress_place(c, s, ant, pol, j, t, port, block, beat, lsb);
      index = ((j * 1024 + beat) * 128) + lsb;
      if (hits.exists(index)) errors++;
      hits[index] = 1;
      if (port != (j % c.egress) || beat < 1 || beat >= block_beats(c)) errors++;
      egress_lane(c, beat, lsb / width, s2, ant2, pol2, t2);
      if (s2 != s || ant2 != ant || pol2 != pol || t2 != t) errors++;
    end
    if (hits.num() != c.sources * 16 * tsamples(c.fmt) * 16) errors++;
    return errors;
  endfunction

endpackage
