# bounded: 24 cycles from reset, every input of the ejector free within the link contract
[options]
mode bmc
depth 24

[engines]
smtbmc yices

[script]
read_slang -f rtl/euf_ejc.f -I dv/formal -D EUF_FML_KEEP -G TILE=0 --top euf_fml_ejc dv/formal/euf_fml_link_contract.sv dv/formal/euf_fml_ejc.sv
prep -top euf_fml_ejc
memory_map
opt_clean

[files]
rtl ../../rtl
dv/formal ../../dv/formal
