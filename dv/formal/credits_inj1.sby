[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -f rtl/euf_inj.f -I dv/formal -G TILE=1 --top euf_fml_inj dv/formal/euf_fml_link_contract.sv dv/formal/euf_fml_inj.sv
prep -top euf_fml_inj
memory_map
opt_clean

[files]
rtl ../../rtl
dv/formal ../../dv/formal
