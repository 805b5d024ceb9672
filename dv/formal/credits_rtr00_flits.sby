[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D EUF_FORMAL -I rtl/include -I dv/formal -G X=0 -G Y=0 --top euf_fml_rtr dv/formal/euf_cg_open.v rtl/common/euf_rr_arb.v rtl/common/euf_credit_cnt.v rtl/common/euf_fifo.v rtl/units/euf_rtr_vcbuf.v rtl/units/euf_rtr_input.v rtl/units/euf_rtr_output.v rtl/units/euf_rtr.v dv/formal/euf_fml_link_contract.sv dv/formal/euf_fml_rtr.sv
prep -top euf_fml_rtr
memory_map
opt_clean
# The links job of the same router proves every other assertion, and this job takes them
# as proved. The sender side of the output contracts and the output credit counts are left
# out, so the flit counts do not rest on what they check.
chformal -remove t:$check r:FLAVOR=assert %i n:*u_out_contract.gen_send_assert.* n:*sender_count %u %i
chformal -assert2assume t:$check n:*flits_* %d

[files]
rtl ../../rtl
dv/formal ../../dv/formal
