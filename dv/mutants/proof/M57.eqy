# Reset value of the write bit of the pending table request. The bit is loaded together with
# the pending bit, which resets to 0, and every use of it (the RAM write enable, the written
# bits, the index and the access read bit) is qualified by that pending bit, so the two bits
# and the serve terms made from them are kept inside one partition.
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
gold-nomatch req_pending_reg
gold-nomatch req_write_reg
gold-nomatch req_serve
gold-nomatch req_table
gold-nomatch req_table_write

# As for M02, only sby is used. A request can wait behind releases for any number of cycles,
# so induction cannot close the partitions that hold it, and PDR proves those over the
# reachable states.
[strategy sby]
use sby
depth 4
engine smtbmc yices

[strategy pdr]
use sby
engine abc pdr
