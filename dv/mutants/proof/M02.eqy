# Lookahead head bit reset value. The register feeds only the head bit of the lookahead output,
# and a receiver reads a lookahead only when its valid bit is set, so the job compares that
# output masked by the valid bit. The flit width is the narrowest the specification allows, as no
# lookahead logic depends on it.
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

# The two registers, the inner lookahead bus that carries them and the take that loads them are
# compared inside one partition, not as cut points. The flit buses are left unmatched so that
# their bits are not proved one by one.
[match *]
gold-nomatch *la_head_reg*
gold-nomatch *la_valid_reg*
gold-nomatch u_output.out_la
gold-nomatch out_la
gold-nomatch u_output.any_take
gold-nomatch u_output.br_flit
gold-nomatch u_output.in_flit
gold-nomatch u_output.st_flit
gold-nomatch u_output.port_i

# Only the sby strategy is used. The sat strategy passed a partition of this port in which sby
# found a difference.
[strategy sby]
use sby
depth 4
engine smtbmc yices
