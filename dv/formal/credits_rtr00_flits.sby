[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D EUF_FORMAL -I rtl/include -I dv/formal -G X=0 -G Y=0 --top euf_fml_rtr dv/formal/euf_cg_open.v rtl/common/euf_rr_arb.v rtl/common/euf_credit_cnt.v rtl/common/euf_fifo.v rtl/units/euf_rtr_vcbuf.v rtl/units/euf_rtr_input.v rtl/units/euf_rtr_output.v rtl/units/euf_rtr.v dv/formal/euf_fml_link_contract.sv dv/formal/euf_fml_rtr.sv
prep -top euf_fml_rtr
memory_map
opt_clean
# The flit counts rest on the contracts of the links and on the helpers kept here, which the
# links job of the same router proves. euf_rtr_chk asserts each of them in every test, except
# the harness's own boot_in_reset and fork_idle. Every other assertion is left out.
select -set keep n:*flits_* n:*receiver_occupancy n:*pick_not_empty n:*switch_one_source n:*switch_read_granted n:*switch_bypass_granted n:*bypass_into_empty n:*fork_idle n:*boot_in_reset
chformal -remove t:$check r:FLAVOR=assert %i @keep %d
chformal -assert2assume t:$check n:*flits_* %d

[files]
rtl ../../rtl
dv/formal ../../dv/formal
