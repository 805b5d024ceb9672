// Lockstep and known-value checks of a gate-level netlist beside its RTL copy.
module euf_gate_watch #(
    parameter int CONTROL_W = 1,
    parameter int DATA_W = 1
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [CONTROL_W-1:0] rtl_control,
    input logic [CONTROL_W-1:0] gate_control,
    input logic [   DATA_W-1:0] rtl_data,
    input logic [   DATA_W-1:0] gate_data
);

  // COUNTS
  // The first edge with reset released is the first at which the outputs must hold.
  int unsigned cycles_checked;
  int unsigned unknown_cycles;
  int unsigned mismatch_cycles;
  logic        out_of_reset;

  function automatic bit differs(input logic [CONTROL_W+DATA_W-1:0] rtl,
                                 input logic [CONTROL_W+DATA_W-1:0] gate);
    for (int i = 0; i < CONTROL_W + DATA_W; i++) begin
      if (!$isunknown(rtl[i]) && gate[i] !== rtl[i]) return 1'b1;
    end
    return 1'b0;
  endfunction

  initial begin
    cycles_checked = 0;
    unknown_cycles = 0;
    mismatch_cycles = 0;
    out_of_reset = 1'b0;
  end

  always @(posedge clk) begin
    if (rst_n === 1'b1) out_of_reset <= 1'b1;
    if (out_of_reset) begin
      cycles_checked++;
      if ($isunknown(gate_control)) begin
        if (unknown_cycles == 0) $error("gate netlist: a control output is unknown after reset");
        unknown_cycles++;
      end
      if (differs({rtl_control, rtl_data}, {gate_control, gate_data})) begin
        if (mismatch_cycles == 0) $error("gate netlist: an output differs from the RTL");
        mismatch_cycles++;
      end
    end
  end

  final begin
    $display("gate netlist: %0d cycles checked, %0d with an unknown control output, %0d with a difference",
             cycles_checked, unknown_cycles, mismatch_cycles);
    if (cycles_checked == 0) $error("gate netlist: no cycle checked");
  end

endmodule
