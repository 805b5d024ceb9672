package rfi_tb_pkg;

  localparam int FlitW = 256;
  localparam int Entries = 16;
  localparam int MaxBlocks = 8;
  localparam int Formats88 = 0;
  localparam int Formats44 = 1;

  // TAP SCHEDULE ITEMS
  typedef struct {
    bit vc;
    bit first;
    bit fmt;
    logic [FlitW-1:0] data;
  } flit_t;

  typedef struct {
    bit vc;
    bit keep;
    int idx;
    int blk;
  } done_t;

  typedef struct {
    int idx;
    int blk;
    int chan;
    logic [15:0] mask;
    bit detect;
  } rel_t;

  typedef struct {
    int cycle;  // exact cycle, or -1 for the first free cycle at or after the cycle in after
    int after;
    bit write;
    bit entry;
    logic [31:0] wdata;
  } req_t;

  // A decision case: table entry fields, sources and the release's detect bit.
  typedef struct {
    int entry;
    bit force_flag;
    int thr;
    int n;
    bit detect;
    int blk;
  } dec_case_t;

  // CELL POWER
  function automatic longint flit_power(logic [FlitW-1:0] data, bit fmt);
    longint sum = 0;
    if (fmt == 1'b0) begin
      for (int k = 0; k < FlitW / 8; k++) begin
        int x = $signed(data[8*k+:8]);
        sum += x * x;
      end
    end else begin
      for (int k = 0; k < FlitW / 4; k++) begin
        int x = $signed(data[4*k+:4]);
        sum += x * x;
      end
    end
    return sum;
  endfunction

  function automatic int popcount16(logic [15:0] v);
    int n = 0;
    for (int k = 0; k < 16; k++) n += v[k];
    return n;
  endfunction

  function automatic int log2_int(int v);
    int r = 0;
    while ((1 << r) < v) r++;
    return r;
  endfunction

  // Seeds are given by name, and the number is derived from the name's characters.
  function automatic int seed_of_name(string name);
    int unsigned h = 32'd2166136261;
    for (int k = 0; k < name.len(); k++) begin
      h = (h ^ name[k]) * 32'd16777619;
    end
    return int'(h & 32'h7fff_ffff);
  endfunction

  // TABLE ENTRY FIELDS
  function automatic logic [31:0] make_entry(bit force_flag, int thr, int gain);
    return {force_flag, 15'(thr), 16'(gain)};
  endfunction

endpackage
