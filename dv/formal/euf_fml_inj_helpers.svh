// HELPERS FOR THE INDUCTION
// Each is an assertion of the injector job, proved with its properties. Included in
// euf_fml_inj.

function automatic logic [2:0] route_at(input int cur_x, input int cur_y, input logic [3:0] dest);
  int dest_x = int'(dest[1:0]);
  int dest_y = int'(dest[3:2]);
  if (dest_x > cur_x) return `EUF_PORT_E;
  if (dest_x < cur_x) return `EUF_PORT_WEST;
  if (dest_y > cur_y) return `EUF_PORT_S;
  if (dest_y < cur_y) return `EUF_PORT_N;
  return `EUF_PORT_L;
endfunction

// CELL QUEUE
// The queue pointers stay inside the three entries, a busy entry holds the route of its
// destination, and the entries of the cell in progress and of the staged VN0 flit stay busy.
wire [2:0] busy_entries = u_inj.entry_busy_reg;
wire [1:0] alloc_ptr = u_inj.alloc_ptr_reg;
wire [1:0] rsp_ptr = u_inj.rsp_ptr_reg;
wire [1:0] launch_ptr = u_inj.launch_ptr_reg;
wire [1:0] cell_entry = u_inj.cell_entry_reg;
wire [1:0] stage_entry = u_inj.stage_entry_reg;
wire cell_act = u_inj.cell_act_reg;
wire [2:0] cell_flit = u_inj.cell_flit_reg;
wire cell_vc = u_inj.cell_vc_reg;
wire stage_valid = u_inj.stage_valid_reg;
wire stage_vn = u_inj.stage_vn_reg;
wire stage_vc = u_inj.stage_vc_reg;
wire stage_head = u_inj.stage_head_reg;
wire stage_tail = u_inj.stage_tail_reg;
wire [3*4-1:0] entry_dest;

for (genvar e = 0; e < 3; e++) begin : gen_entry
  wire [2:0] entry_port = u_inj.entry_port_reg[e];

  assign entry_dest[e*4+:4] = {u_inj.entry_dy_reg[e], u_inj.entry_dx_reg[e]};

  always @(posedge clk) begin
    if (live && busy_entries[e]) begin
      entry_route_of_dest : assert (entry_port == route_at(TX, TY, entry_dest[e*4+:4])
          && int'(entry_dest[e*4+:2]) < MESH_X && int'(entry_dest[e*4+2+:2]) < MESH_Y);
    end
  end
end

// Reads in flight to the staging, requested or answered in part, belong to the entries from
// the response pointer on, in order, and end at the allocation pointer. An entry holds a
// launched cell only while that cell is in progress or staged.
wire [2:0] ready_entries = u_inj.entry_ready_reg;
wire [2:0] miss_entries = u_inj.entry_miss_reg;
wire [2:0] sent_entries = u_inj.entry_sent_reg;
wire [2:0] reads_in_flight = reads_open_reg + 3'(u_inj.stg_rd_req_reg);
wire [2:0] awaiting;
wire stage_cell = stage_valid && !stage_vn;

for (genvar e = 0; e < 3; e++) begin : gen_queue
  wire [1:0] from_rsp = (2'(e) >= rsp_ptr) ? 2'(e) - rsp_ptr : 2'(e) + 2'd3 - rsp_ptr;

  assign awaiting[e] = busy_entries[e] && (!ready_entries[e] || (2'(e) == rsp_ptr
      && second_word_reg));

  always @(posedge clk) begin
    if (live) begin
      awaiting_in_order : assert (awaiting[e] == (3'(from_rsp) < reads_in_flight));
      if (busy_entries[e] && sent_entries[e]) begin
        sent_in_flight : assert ((cell_act && cell_entry == 2'(e))
            || (stage_cell && stage_entry == 2'(e)));
      end
    end
  end
end

wire [2:0] alloc_expected = 3'(rsp_ptr) + reads_in_flight;

always @(posedge clk) begin
  if (live) begin
    queue_pointers : assert (alloc_ptr < 2'd3 && rsp_ptr < 2'd3 && launch_ptr < 2'd3
        && cell_entry < 2'd3 && stage_entry < 2'd3);
    reads_counted : assert (reads_in_flight <= 3'd3 && 3'(alloc_ptr) == ((alloc_expected >= 3'd3)
        ? alloc_expected - 3'd3 : alloc_expected));
    if (second_word_reg) begin
      second_word_entry : assert (reads_in_flight != '0 && busy_entries[rsp_ptr]
          && ready_entries[rsp_ptr] && !miss_entries[rsp_ptr]);
    end
    if (cell_act) begin
      cell_entry_busy : assert (busy_entries[cell_entry] && sent_entries[cell_entry]);
    end
    if (stage_cell) begin
      stage_entry_busy : assert (busy_entries[stage_entry] && sent_entries[stage_entry]);
    end
    if (cell_act && stage_cell) begin
      stage_of_cell : assert ((stage_entry == cell_entry) == !stage_tail);
      if (stage_entry == cell_entry) begin
        stage_vc_of_cell : assert (stage_vc == cell_vc);
      end
    end
  end
end

// CELL IN PROGRESS
// A cell that has started holds the credits of its remaining payload flits, because it starts
// only with all six home.
wire [2:0] cell_credits = cell_vc ? 3'(u_inj.gen_credit[1].u_credit.count_reg)
    : 3'(u_inj.gen_credit[0].u_credit.count_reg);

always @(posedge clk) begin
  if (live && cell_act) begin
    cell_flit_range : assert (cell_flit >= 3'd1 && cell_flit <= 3'd4);
    cell_credits_held : assert (cell_credits >= 3'd5 - cell_flit);
  end
end

// DECISION STAGE
// The decision stage goes with the lookahead on the link and carries its destination. A VN1
// flit is a head and a tail.
wire [3:0] la_dest = loc_la[`EUF_LA_DX_LSB+:4];

always @(posedge clk) begin
  if (live) begin
    stage_with_la : assert (stage_valid == loc_la[`EUF_LA_VALID]);
    if (stage_valid) begin
      stage_matches_la : assert (stage_vn == loc_la[`EUF_LA_VN] && stage_vc == loc_la[`EUF_LA_VC]
          && stage_head == loc_la[`EUF_LA_HEAD] && (!stage_vn || stage_tail));
      if (stage_vn) begin
        stage_v1_dest : assert (u_inj.stage_v1_reg[3:0] == la_dest);
      end else begin
        stage_dest : assert (entry_dest[stage_entry*4+:4] == la_dest);
      end
    end
  end
end

// PACKET STATE
// A VN0 VC is open on the link, counting the flit of the lookahead on the link, exactly while
// a cell is in progress on it. That cell's destination is the packet's.
for (genvar v = 0; v < 2; v++) begin : gen_packet
  wire la_here = loc_la[`EUF_LA_VALID] && !loc_la[`EUF_LA_VN] && loc_la[`EUF_LA_VC] == v;
  wire flit_here = flit[`EUF_LF_VALID] && !flit[`EUF_LF_VN] && flit[`EUF_LF_VC] == v;
  wire open_after_flit = flit_here ? !flit[`EUF_LF_TAIL] : open[v];
  wire open_after_la = la_here ? !stage_tail : open_after_flit;
  wire cell_here = cell_act && cell_vc == v;

  always @(posedge clk) begin
    if (live) begin
      cell_open : assert (cell_here == open_after_la);
      if (la_here) begin
        la_head_when_closed : assert (loc_la[`EUF_LA_HEAD] == !open_after_flit);
      end
      if (cell_here && !(la_here && loc_la[`EUF_LA_HEAD])) begin
        cell_dest : assert (pkt_dest[v*4+:4] == entry_dest[cell_entry*4+:4]);
      end
      if (cell_here && la_here) begin
        cell_stage_entry : assert (stage_entry == cell_entry);
      end
    end
  end
end
