# CLOCK
# The uncertainty stands for jitter and for the skew before the clock tree. A hold check
# launches and captures on the same edge, so jitter does not enter it, and the layout times
# the skew from the propagated tree, so hold takes no uncertainty. The layout pads hold by its
# own margin (HOLD_SLACK_MARGIN).
set clock_period 2353
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 0 [get_clocks clk]

# PORT GROUPS
# Mesh and notification links run between neighbouring tiles. The reset comes from the reset
# pipeline of the array and the control ports from its control block, both flops on the same
# clock tree as the tile. The streams and the test enable are pins of the array.
set link_inputs [get_ports {link_in_flit[*] link_in_la[*] link_out_credit[*] ntf_from_n[*] \
    ntf_from_e[*] ntf_from_s[*] ntf_from_w[*]}]
set link_outputs [get_ports {link_out_flit[*] link_out_la[*] link_in_credit[*] ntf_node[*]}]
set control_inputs [get_ports {rst_n cfg_bus[*] commit_req halt_req v1_req_valid \
    v1_req_data[*] v1_rsp_credit}]
set control_outputs [get_ports {v1_req_ready v1_rsp_flit[*] st_* round_count[*] skip_count[*] \
    ptr_ts[*] ptr_group[*] act_cfg[*] ev_irq[*]}]
set pin_inputs [get_ports {s_axis_tdata[*] s_axis_tvalid s_axis_tlast m_axis_tready test_en}]
set pin_outputs [get_ports {s_axis_tready m_axis_tdata[*] m_axis_tvalid m_axis_tlast}]

# REFERENCE CLOCK
# Every flop of the array hangs on one clock tree with about the insertion delay of the tile's
# own, so the delays of ports inside the array count from the clock at one of the tile's link
# flops (the reference pin) and the insertion delay cancels.
set reference [get_pins {u_rtr.gen_out[0].u_out.out_ctrl_reg[0]*/CLK}]

# LINK BUDGETS
# A link output leaves a flop, so its side gets 25% of the period for the clock-to-output time,
# the buffers to the tile edge and the skew between the two leaves. The wire between abutted
# tiles gets 5% and the receiving tile the remaining 70%, which the lookahead arbitration and
# the credit counters behind a link input need. A link changes no earlier than the reference
# edge on either side.
set link_out_side [expr {round(0.25 * $clock_period)}]
set link_wire [expr {round(0.05 * $clock_period)}]
set link_in_side [expr {$clock_period - $link_out_side - $link_wire}]

set_input_delay -clock clk -reference_pin $reference -max \
  [expr {$link_out_side + $link_wire}] $link_inputs
set_input_delay -clock clk -reference_pin $reference -min 0 $link_inputs
set_output_delay -clock clk -reference_pin $reference -max \
  [expr {$link_wire + $link_in_side}] $link_outputs
set_output_delay -clock clk -reference_pin $reference -min 0 $link_outputs

# CONTROL AND PIN BUDGETS
# The budgets of the array's own ports, with the control ports counted from the reference pin.
set input_max [expr {round(0.30 * $clock_period)}]
set input_min [expr {round(0.05 * $clock_period)}]
set output_max [expr {round(0.30 * $clock_period)}]
set output_min -50

set_input_delay -clock clk -reference_pin $reference -max $input_max $control_inputs
set_input_delay -clock clk -reference_pin $reference -min $input_min $control_inputs
set_output_delay -clock clk -reference_pin $reference -max $output_max $control_outputs
set_output_delay -clock clk -reference_pin $reference -min $output_min $control_outputs
set_input_delay -clock clk -max $input_max $pin_inputs
set_input_delay -clock clk -min $input_min $pin_inputs
set_output_delay -clock clk -max $output_max $pin_outputs
set_output_delay -clock clk -min $output_min $pin_outputs

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [concat $link_inputs $control_inputs $pin_inputs]
set_load 4 [all_outputs]

# RESET NET
# The reset drives every register of the tile and stays unbuffered until placement, so
# synthesis (EUF_IDEAL_RESET=1) takes it as ideal and times the data pins behind it.
if {[info exists ::env(EUF_IDEAL_RESET)] && $::env(EUF_IDEAL_RESET)} {
  set_ideal_network [get_ports rst_n]
}
