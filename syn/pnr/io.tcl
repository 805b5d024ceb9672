set link_width [expr {5 + 256}]
set lookahead_width 11
set credit_width 4
set notify_width 25
set edges {top right bottom left}
set from_ports {ntf_from_n ntf_from_e ntf_from_s ntf_from_w}

proc bus_bits {name width index} {
  set bits {}
  for {set bit [expr {$index * $width}]} {$bit < ($index + 1) * $width} {incr bit} {
    lappend bits "${name}\[$bit\]"
  }
  return $bits
}

# LINK PINS
# Each link sits on the edge that faces its neighbour (N top, E right, S bottom, W left).
for {set direction 0} {$direction < 4} {incr direction} {
  set pins [concat \
    [bus_bits link_in_flit $link_width $direction] \
    [bus_bits link_out_flit $link_width $direction] \
    [bus_bits link_in_la $lookahead_width $direction] \
    [bus_bits link_out_la $lookahead_width $direction] \
    [bus_bits link_in_credit $credit_width $direction] \
    [bus_bits link_out_credit $credit_width $direction] \
    [bus_bits [lindex $from_ports $direction] $notify_width 0]]
  set_io_pin_constraint -pin_names $pins -region [lindex $edges $direction]:*
}
