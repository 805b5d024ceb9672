+incdir+rtl/include
rtl/common/euf_fifo.v
rtl/common/euf_ram_sp.v
rtl/common/euf_credit_cnt.v
rtl/common/euf_rr_arb.v
rtl/units/euf_ing.v
rtl/units/euf_stg_slots.v
rtl/units/euf_stg_port.v
rtl/units/euf_stg.v
