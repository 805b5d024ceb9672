# Reset value of the VC bit of tree stage 1. The bit reaches only the VC bit of stage 2, which
# loads it only while the stage 1 valid bit is set, and that bit resets to 0. The valid and VC
# bits of both stages are kept inside one partition and compared by induction.
# The whole unit is compared at a flit width of 64 bits, as no logic around these bits depends
# on the width. The channel table RAM is a black box, whose inputs are compared and whose
# outputs are cut points. The names of internal wires are purged, so that the datapath wires
# do not become partitions of their own. The registers keep their names.
[gold]
read_verilog -Igold/rtl/include gold/rtl/common/euf_ram_sp.v gold/rtl/units/euf_rfi.v
blackbox euf_ram_sp
chparam -set FLIT_W 64 euf_rfi
prep -top euf_rfi
flatten
opt_clean -purge

[gate]
read_verilog -Igate/rtl/include gate/rtl/common/euf_ram_sp.v gate/rtl/units/euf_rfi.v
blackbox euf_ram_sp
chparam -set FLIT_W 64 euf_rfi
prep -top euf_rfi
flatten
opt_clean -purge

[match *]
gold-nomatch s1_valid_reg
gold-nomatch s1_vc_reg
gold-nomatch s2_valid_reg
gold-nomatch s2_vc_reg

# As for M02, only the sby strategy is used.
[strategy sby]
use sby
depth 4
engine smtbmc yices
