[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D EUF_FORMAL -D EUF_FML_RTR_SA -I rtl/include -I dv/formal -G X=0 -G Y=0 --top euf_fml_rtr dv/formal/euf_cg_open.v rtl/common/euf_rr_arb.v rtl/common/euf_credit_cnt.v rtl/common/euf_fifo.v rtl/units/euf_rtr_vcbuf.v rtl/units/euf_rtr_input.v rtl/units/euf_rtr_output.v rtl/units/euf_rtr.v dv/formal/euf_fml_link_contract.sv dv/formal/euf_fml_rtr.sv
prep -top euf_fml_rtr
memory_map
opt_clean

[files]
rtl ../../rtl
dv/formal ../../dv/formal
