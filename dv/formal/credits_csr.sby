[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D EUF_FORMAL -I rtl/include -I dv/formal --top euf_fml_csr rtl/units/euf_csr.v dv/formal/euf_fml_link_contract.sv dv/formal/euf_fml_csr.sv
prep -top euf_fml_csr
memory_map
opt_clean

[files]
rtl ../../rtl
dv/formal ../../dv/formal
