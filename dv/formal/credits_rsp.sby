[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
# Every unit is read as a black box and then cut to free outputs, which leaves the glue of the
# top and the tiles with their reset pipes.
read_slang -f rtl/euf_top.f -I dv/formal --top euf_fml_rsp --blackboxed-module euf_mode --blackboxed-module euf_ntf --blackboxed-module euf_ing --blackboxed-module euf_stg --blackboxed-module euf_inj --blackboxed-module euf_rtr --blackboxed-module euf_ejc --blackboxed-module euf_rfi --blackboxed-module euf_seq --blackboxed-module euf_requant --blackboxed-module euf_tgt --blackboxed-module euf_pwr --blackboxed-module euf_csr dv/formal/euf_fml_link_contract.sv dv/formal/euf_fml_rsp.sv
hierarchy -top euf_fml_rsp
cutpoint -blackbox
prep -top euf_fml_rsp
flatten
opt_clean

[files]
rtl ../../rtl
dv/formal ../../dv/formal
