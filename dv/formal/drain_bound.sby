# bounded: a model check of 400 cycles (3.1 rounds of 128 cycles from reset), not an unbounded proof.

[options]
mode bmc
depth 400

[engines]
smtbmc yices

[script]
read_verilog -sv -formal -D EUF_FORMAL -I . euf_cg_open.v euf_credit_cnt.v euf_fifo.v euf_ram_1r1w.v euf_ram_sp.v euf_rr_arb.v euf_rst_pipe.v euf_csr.v euf_pwr.v euf_mode.v euf_ntf.v euf_ing.v euf_stg_slots.v euf_stg_port.v euf_stg.v euf_inj_sched.v euf_inj.v euf_rtr_vcbuf.v euf_rtr_input.v euf_rtr_output.v euf_rtr.v euf_ejc_bank.v euf_ejc.v euf_seq.v euf_tgt.v euf_tile.v euf_top.v euf_drain_chk.sv euf_fml_env.sv euf_fml_drain.sv
hierarchy -top euf_fml_drain
proc
flatten
tcl euf_fml_taps.tcl euf_fml_drain tile_rst_n=rst_n rnd_start=rnd_start rnd_num=rnd_num rnd_ts=rnd_ts rnd_group=rnd_group rnd_cfg=rnd_cfg rnd_close=rnd_close rnd_close_num=rnd_close_num act_cfg=act_cfg rel_valid=rel_valid rel_ready=rel_ready rel_ts=rel_ts rel_chan=rel_chan
prep -top euf_fml_drain
setundef -zero -init
setundef -zero

[files]
../../rtl/include/euf_cfg_source.vh
../../rtl/include/euf_defs.vh
../../rtl/include/euf_ref_sched.vh
../../rtl/include/euf_ts_below.vh
euf_cg_open.v
../../rtl/common/euf_credit_cnt.v
../../rtl/common/euf_fifo.v
../../rtl/common/euf_ram_1r1w.v
../../rtl/common/euf_ram_sp.v
../../rtl/common/euf_rr_arb.v
../../rtl/common/euf_rst_pipe.v
../../rtl/units/euf_csr.v
../../rtl/units/euf_pwr.v
../../rtl/units/euf_mode.v
../../rtl/units/euf_ntf.v
../../rtl/units/euf_ing.v
../../rtl/units/euf_stg_slots.v
../../rtl/units/euf_stg_port.v
../../rtl/units/euf_stg.v
../../rtl/units/euf_inj_sched.v
../../rtl/units/euf_inj.v
../../rtl/units/euf_rtr_vcbuf.v
../../rtl/units/euf_rtr_input.v
../../rtl/units/euf_rtr_output.v
../../rtl/units/euf_rtr.v
../../rtl/units/euf_ejc_bank.v
../../rtl/units/euf_ejc.v
../../rtl/units/euf_seq.v
../../rtl/units/euf_tgt.v
../../rtl/top/euf_tile.v
../../rtl/top/euf_top.v
../checkers/euf_drain_chk.sv
euf_fml_env.sv
euf_fml_drain.sv
euf_fml_taps.tcl
