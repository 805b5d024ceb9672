# Cover run of the forking router harness, outside make formal: within the depth of the
# bounded job, a fork sends its branch toward BF_TILE to its tail and a forked cell leaves
# whole on the local output.

[options]
mode cover
depth 10

[engines]
smtbmc yices

[script]
read_slang -D EUF_FORMAL -I rtl/include -I dv/formal -G X=1 -G Y=0 --top euf_fml_rtr_fork dv/formal/euf_cg_open.v rtl/common/euf_rr_arb.v rtl/common/euf_credit_cnt.v rtl/common/euf_fifo.v rtl/units/euf_rtr_vcbuf.v rtl/units/euf_rtr_input.v rtl/units/euf_rtr_output.v rtl/units/euf_rtr.v dv/formal/euf_fml_link_contract.sv dv/formal/euf_fml_rtr_fork.sv
prep -top euf_fml_rtr_fork
memory_map
opt_clean

[files]
rtl ../../../rtl
dv/formal ../../../dv/formal
