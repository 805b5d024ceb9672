[options]
mode prove
multiclock on
depth 8

[engines]
smtbmc yices

[script]
read_verilog -formal dv/formal/euf_formal_clock.v
read_slang -D EUF_FORMAL_CREDITS -f rtl/euf_top.f -I dv/formal --top euf_formal_top dv/formal/euf_formal_link.sv dv/formal/euf_formal_top.sv
prep -top euf_formal_top
memory_map
opt_clean

[files]
rtl ../../rtl
dv/formal ../../dv/formal
