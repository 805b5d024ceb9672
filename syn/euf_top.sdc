# Eufaula-CT constraints for synthesis and layout, times in ps.

# CLOCK
# The uncertainty stands for jitter and for the skew before the clock tree. A hold check
# launches and captures on the same edge, so jitter does not enter it, and after the clock tree
# the skew is timed from the propagated clock, so hold takes no uncertainty. The layout pads
# hold by its own margin (HOLD_SLACK_MARGIN).
set clock_period 2353
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 0 [get_clocks clk]

# PORT BUDGETS
# Every port is timed against clk with the budgets of syn/README.rst, section Budgets.
set input_max [expr {round(0.30 * $clock_period)}]
set input_min [expr {round(0.05 * $clock_period)}]
set output_max [expr {round(0.30 * $clock_period)}]
set output_min -50

set data_inputs [all_inputs -no_clocks]

set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# RESET NETS
# The reset pipelines drive every register of a tile and stay unbuffered until placement, so
# synthesis (EUF_IDEAL_RESET=1) takes their outputs as ideal and times the data pins behind
# them. Layout buffers these nets and times them as ordinary paths.
if {[info exists ::env(EUF_IDEAL_RESET)] && $::env(EUF_IDEAL_RESET)} {
  set_ideal_network [get_nets {tile_rst_n[*] csr_rst_n}]
}
