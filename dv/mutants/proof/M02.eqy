# Lookahead head bit reset value. The receiver reads a lookahead only when its valid bit is set,
# so the output port is compared through a view that masks the lookahead with that bit. The
# flit width is the narrowest the specification allows, as no lookahead logic depends on it.
[gold]
read_verilog -Igold/rtl/include gold/rtl/common/euf_credit_cnt.v gold/rtl/common/euf_rr_arb.v gold/rtl/units/euf_rtr_output.v gold/dv/mutants/proof/euf_rtr_output_la_view.v
chparam -set FLIT_W 64 euf_rtr_output_la_view
prep -top euf_rtr_output_la_view
flatten

[gate]
read_verilog -Igate/rtl/include gate/rtl/common/euf_credit_cnt.v gate/rtl/common/euf_rr_arb.v gate/rtl/units/euf_rtr_output.v gate/dv/mutants/proof/euf_rtr_output_la_view.v
chparam -set FLIT_W 64 euf_rtr_output_la_view
prep -top euf_rtr_output_la_view
flatten

# The two registers are compared as state inside one partition, not as cut points.
[match *]
gold-nomatch *la_head_reg*
gold-nomatch *la_valid_reg*

[strategy sat]
use sat
depth 4

[strategy sby]
use sby
depth 4
engine smtbmc yices
