+incdir+rtl/include
rtl/common/euf_credit_cnt.v
rtl/common/euf_fifo.v
rtl/common/euf_rr_arb.v
rtl/units/euf_inj_sched.v
rtl/units/euf_inj.v
rtl/units/euf_tgt.v
