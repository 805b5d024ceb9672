# Ties each checker's open tile signals to the flattened tile, by name.
set top [lindex $argv 0]
set signals [lrange $argv 1 end]
yosys cd $top
for {set tile 0} {$tile < 4} {incr tile} {
  foreach signal $signals {
    set here [lindex [split $signal =] 0]
    set there [lindex [split $signal =] 1]
    yosys connect -nounset -set "gen_chk\[$tile\].$here" "u_env.u_dut.gen_tile\[$tile\].u_tile.$there"
  }
}
yosys cd ..
