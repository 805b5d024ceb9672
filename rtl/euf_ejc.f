+incdir+rtl/include
rtl/common/euf_ram_sp.v
rtl/common/euf_fifo.v
rtl/units/euf_ejc_bank.v
rtl/units/euf_ejc.v
rtl/units/euf_rfi.v
rtl/units/euf_seq.v
rtl/units/euf_requant.v
