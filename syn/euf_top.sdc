# Eufaula-CT constraints for synthesis and layout, times in ps.

# CLOCK
# The uncertainty stands for jitter and for the skew before the clock tree. A hold check
# launches and captures on the same edge, so jitter does not enter it, and after the clock tree
# the skew is timed from the propagated clock, so hold takes no uncertainty. The layout pads
# hold by its own margin (HOLD_SLACK_MARGIN).
set clock_period 2353
create_clock -name clk -period $clock_period [get_ports clk]

# CHIP CLOCK
# The ports are timed against the clock at the flops of the chip around the array, which see
# it one clock tree after the clock port, as the flops of the array do. Its latency is the latest
# arrival of the array's own tree in the 2x2 layout, at the slow corner for the inputs, whose
# setup binds there, and at the fast corner for the outputs, whose hold binds there. The two
# virtual clocks carry it as source latency because the layout drops the network latency of a
# virtual clock once clocks are propagated. Until the tree is built, clk takes the input figure
# as ideal latency, so that every port keeps its budget there too. The layout replaces both
# source latencies at every step by the arrival of its own tree at the registers, so these
# two figures hold for synthesis and the open tools only.
set tree_latency_slow 728
set tree_latency_fast 472
create_clock -name chip_in_clk -period $clock_period
create_clock -name chip_out_clk -period $clock_period
set_clock_latency -source $tree_latency_slow [get_clocks chip_in_clk]
set_clock_latency -source $tree_latency_fast [get_clocks chip_out_clk]
set_clock_latency $tree_latency_slow [get_clocks clk]

set_clock_uncertainty -setup 50 [all_clocks]
set_clock_uncertainty -hold 0 [all_clocks]

# PORT BUDGETS
# Every port is timed against the chip clock with the budgets of syn/README.rst, section Budgets.
set input_max [expr {round(0.30 * $clock_period)}]
set input_min [expr {round(0.05 * $clock_period)}]
set output_max [expr {round(0.30 * $clock_period)}]
set output_min -50

set data_inputs [all_inputs -no_clocks]

set_input_delay -clock chip_in_clk -max $input_max $data_inputs
set_input_delay -clock chip_in_clk -min $input_min $data_inputs
set_output_delay -clock chip_out_clk -max $output_max [all_outputs]
set_output_delay -clock chip_out_clk -min $output_min [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# RESET NETS
# The reset pipelines drive every register of a tile and stay unbuffered until placement, so
# synthesis (EUF_IDEAL_RESET=1) takes their outputs as ideal and times the data pins behind
# them. Layout buffers these nets and times them as ordinary paths.
if {[info exists ::env(EUF_IDEAL_RESET)] && $::env(EUF_IDEAL_RESET)} {
  set_ideal_network [get_nets {tile_rst_n[*] csr_rst_n}]
}
