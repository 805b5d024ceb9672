+incdir+rtl/include
rtl/units/euf_ntf.v
rtl/units/euf_mode.v
