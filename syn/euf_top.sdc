# Eufaula-CT constraints for synthesis and layout, times in ps.

# CLOCK
set clock_period 2353
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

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
