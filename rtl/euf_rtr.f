+incdir+rtl/include
rtl/common/euf_cg.v
rtl/common/euf_rr_arb.v
rtl/common/euf_credit_cnt.v
rtl/common/euf_fifo.v
rtl/units/euf_rtr_vcbuf.v
rtl/units/euf_rtr_input.v
rtl/units/euf_rtr_output.v
rtl/units/euf_rtr.v
