[options]
mode bmc
depth 10
# bounded: 10 cycles from a free start, with a reset anywhere in them

[engines]
smtbmc yices

[script]
read_slang -D EUF_FORMAL -I rtl/include -I dv/formal -G X=1 -G Y=0 --top euf_fml_rtr_fork dv/formal/euf_cg_open.v rtl/common/euf_rr_arb.v rtl/common/euf_credit_cnt.v rtl/common/euf_fifo.v rtl/units/euf_rtr_vcbuf.v rtl/units/euf_rtr_input.v rtl/units/euf_rtr_output.v rtl/units/euf_rtr.v dv/formal/euf_fml_link_contract.sv dv/formal/euf_fml_rtr_fork.sv
prep -top euf_fml_rtr_fork
memory_map
opt_clean

[files]
rtl ../../rtl
dv/formal ../../dv/formal
