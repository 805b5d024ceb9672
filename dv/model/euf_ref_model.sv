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
  } cfg_t;

  typedef struct {
    int              port;
    longint unsigned ts;
    int              chan;
    bit [15:0]       mask;
    cfg_t            cfg;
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

  // POINTER LOAD
  // A commit on a halted fabric loads the pointer with (START_TS, 0). The groups from the
  // pointer at the halt up to START_TS make no round, no block and no skip, and each of them
  // that a source sent is lost there once, as a stale, late or overflowing group.
  bit              load_set;
  longint unsigned load_from_ts;
  int              load_from_group;
  longint unsigned load_to_ts;
  int              lost_groups[MaxPorts];  // per source, groups lost to the load

  // ROUND TIMING
  localparam int RoundCycles = 128;  // 16 slots of 8 cycles
  localparam int GroupCycles = 136;  // 128 ingress beats at 16 in every 17 cycles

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
    end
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
    if (c.fmt == 1'b0) begin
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
    if (c.fmt == 1'b0) begin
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
    return 1 + 8 * c.sources;
  endfunction

  function automatic bit [127:0] block_header(block_t b);
    bit [127:0] h;
    h = '0;
    h[63:0] = b.ts;
    h[76:64] = b.chan[12:0];
    h[95:80] = b.mask;
    h[96] = b.cfg.fmt;
    h[98:97] = 2'(scode(b.cfg));
    h[99] = 1'(ecode(b.cfg));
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
    width = b.cfg.fmt ? 8 : 16;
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
      if (width == 16) v[elsb+:16] = src[ilsb+:16];
      else v[elsb+:8] = src[ilsb+:8];
    end
    return v;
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
            expected[e].push_back(b);
            predicted_blocks++;
            for (int s = 0; s < c.sources; s++) begin
              masked_cells[e] += mask[s] ? 0 : 1;
              recv_cells[e] += mask[s] ? 1 : 0;
            end
          end
        end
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
    width = c.fmt ? 8 : 16;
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
