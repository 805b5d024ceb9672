+incdir+rtl/include
rtl/common/euf_cg.v
rtl/common/euf_credit_cnt.v
rtl/common/euf_fifo.v
rtl/common/euf_ram_1r1w.v
rtl/common/euf_ram_sp.v
rtl/common/euf_rr_arb.v
rtl/common/euf_rst_pipe.v
rtl/units/euf_csr.v
rtl/units/euf_pwr.v
rtl/units/euf_mode.v
rtl/units/euf_ntf.v
rtl/units/euf_ing.v
rtl/units/euf_stg_slots.v
rtl/units/euf_stg_port.v
rtl/units/euf_stg.v
rtl/units/euf_inj_sched.v
rtl/units/euf_inj.v
rtl/units/euf_rtr_vcbuf.v
rtl/units/euf_rtr_input.v
rtl/units/euf_rtr_output.v
rtl/units/euf_rtr.v
rtl/units/euf_ejc_bank.v
rtl/units/euf_ejc.v
rtl/units/euf_rfi.v
rtl/units/euf_seq.v
rtl/units/euf_requant.v
rtl/units/euf_tgt.v
rtl/top/euf_tile.v
rtl/top/euf_top.v
