[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -f rtl/euf_ejc.f -I dv/formal -G TILE=3 --top euf_fml_ejc dv/formal/euf_fml_link_contract.sv dv/formal/euf_fml_ejc.sv
prep -top euf_fml_ejc
memory_map
opt_clean

[files]
rtl ../../rtl
dv/formal ../../dv/formal
