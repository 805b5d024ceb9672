# Test suite: bench file lists, tops and plusargs per test.

TESTS :=
# Tests that fail and stay in the suite, each with its line in the README's known issues.
KNOWN_FAIL :=
# Tests that run in make regress only, each beside its 2x2 form in dv/tests/suite_2x2.mk, with
# the reason in the regress-only table of the verification notes.
REGRESS_ONLY :=

# ROUTER
TESTS += rtr_all_a rtr_all_b rtr_all_c
BENCH_rtr_all_a := dv/tb/rtr/rtr.f
TOP_rtr_all_a := tb_rtr
ARGS_rtr_all_a := +PATTERN=all +SEED=1
BENCH_rtr_all_b := dv/tb/rtr/rtr.f
TOP_rtr_all_b := tb_rtr
ARGS_rtr_all_b := +PATTERN=all +SEED=2
BENCH_rtr_all_c := dv/tb/rtr/rtr.f
TOP_rtr_all_c := tb_rtr
ARGS_rtr_all_c := +PATTERN=all +SEED=3

# INJECTOR AND TILE TARGET
TESTS += inj_a inj_b
BENCH_inj_a := dv/tb/inj/inj.f
TOP_inj_a := tb_inj
ARGS_inj_a :=
BENCH_inj_b := dv/tb/inj/inj.f
TOP_inj_b := tb_inj
ARGS_inj_b :=
SEED_inj_b := 2
# The target of a tile other than BF_TILE, whose beamformer counters read zero
TESTS += inj_no_bf
BENCH_inj_no_bf := dv/tb/inj/inj.f
TOP_inj_no_bf := tb_inj
ARGS_inj_no_bf := -G TGT_HAS_BF=0
SEED_inj_no_bf := 3

# POWER CONTROL OF THE BEAMFORMER UNITS
TESTS += pwr_bf
BENCH_pwr_bf := dv/tb/pwr/pwr.f
TOP_pwr_bf := tb_pwr

# EJECTOR AND SEQUENCER
TESTS += ejc_a ejc_b ejc_dec_early
BENCH_ejc_a := dv/tb/ejc/ejc.f
TOP_ejc_a := tb_ejc
ARGS_ejc_a :=
BENCH_ejc_b := dv/tb/ejc/ejc.f
TOP_ejc_b := tb_ejc
ARGS_ejc_b :=
SEED_ejc_b := 2
BENCH_ejc_dec_early := dv/tb/ejc/ejc.f
TOP_ejc_dec_early := tb_ejc
ARGS_ejc_dec_early := +DEC_DELAY=1

# The beamformer mode of the ejector and sequencer, at BF_TILE of the 4x4 array
TESTS += ejc_bf_a ejc_bf_b
BENCH_ejc_bf_a := dv/tb/ejc/ejc_bf.f
TOP_ejc_bf_a := tb_ejc_bf
ARGS_ejc_bf_a :=
BENCH_ejc_bf_b := dv/tb/ejc/ejc_bf.f
TOP_ejc_bf_b := tb_ejc_bf
ARGS_ejc_bf_b :=
SEED_ejc_bf_b := 2

# MODE AND NOTIFICATION
TESTS += mode_a mode_b mode_random_state
BENCH_mode_a := dv/tb/mode/mode.f
TOP_mode_a := tb_mode
BENCH_mode_b := dv/tb/mode/mode.f
TOP_mode_b := tb_mode
SEED_mode_b := 2
BENCH_mode_random_state := dv/tb/mode/mode.f
TOP_mode_random_state := tb_mode
ARGS_mode_random_state = $(call SIM_RANDOM_STATE,7,euf_mode)

# TOP SMOKE
TESTS += smoke_2x2 smoke_4x4
BENCH_smoke_2x2 := dv/tb/top_smoke/smoke.f
TOP_smoke_2x2 := tb_smoke
BENCH_smoke_4x4 := dv/tb/top_smoke/smoke.f
TOP_smoke_4x4 := tb_smoke
ARGS_smoke_4x4 := -G MESH_X=4 -G MESH_Y=4

# INGRESS AND STAGING
TESTS += stg_a stg_small stg_random_state
BENCH_stg_a := dv/tb/stg/stg.f
TOP_stg_a := tb_stg
BENCH_stg_small := dv/tb/stg/stg.f
TOP_stg_small := tb_stg
ARGS_stg_small := -G STG_BYTES=8192
BENCH_stg_random_state := dv/tb/stg/stg.f
TOP_stg_random_state := tb_stg
ARGS_stg_random_state = $(call SIM_RANDOM_STATE,3,euf_stg)
# A stream past START_TS that goes down on a halted fabric, then a load two frames back
TESTS += stg_start_far_down stg_start_far_down_small
BENCH_stg_start_far_down := dv/tb/stg/stg.f
TOP_stg_start_far_down := tb_stg
ARGS_stg_start_far_down := +CASE=start_far_down
BENCH_stg_start_far_down_small := dv/tb/stg/stg.f
TOP_stg_start_far_down_small := tb_stg
ARGS_stg_start_far_down_small := -G STG_BYTES=8192 +CASE=start_far_down
# Groups held a frame ahead, the link lost and the stream restarted behind: the held frame
# refuses a layout change until a load empties the staging (with the port down, and with the
# stream up, which keeps the stream's frame)
TESTS += stg_start_high_water stg_start_high_water_small
BENCH_stg_start_high_water := dv/tb/stg/stg.f
TOP_stg_start_high_water := tb_stg
ARGS_stg_start_high_water := +CASE=start_high_water
BENCH_stg_start_high_water_small := dv/tb/stg/stg.f
TOP_stg_start_high_water_small := tb_stg
ARGS_stg_start_high_water_small := -G STG_BYTES=8192 +CASE=start_high_water
TESTS += stg_start_high_water_live stg_start_high_water_live_small
BENCH_stg_start_high_water_live := dv/tb/stg/stg.f
TOP_stg_start_high_water_live := tb_stg
ARGS_stg_start_high_water_live := +CASE=start_high_water_live
BENCH_stg_start_high_water_live_small := dv/tb/stg/stg.f
TOP_stg_start_high_water_live_small := tb_stg
ARGS_stg_start_high_water_live_small := -G STG_BYTES=8192 +CASE=start_high_water_live

# TOP LEVEL
# The NumPy vectors are made at build time in dv/tests/cases and are not committed.
MESH_2X2 := +define+EUF_TB_MESH_X=2 +define+EUF_TB_MESH_Y=2
TOP_TESTS := top_model top_e2e top_e2e_2x2 top_numpy top_target1 top_target1_44 top_target2 \
  top_target1_ref top_target1_44_ref top_target2_ref \
  top_reset top_errors top_skew top_dead top_backpressure top_random_state_a top_random_state_b
TESTS += $(TOP_TESTS)
$(foreach t,$(TOP_TESTS),$(eval BENCH_$(t) := dv/tb/top/top.f)$(eval TOP_$(t) := tb_top))
ARGS_top_model := $(MESH_2X2) +TEST=model
ARGS_top_e2e := +TEST=e2e
ARGS_top_e2e_2x2 := $(MESH_2X2) +TEST=e2e
ARGS_top_numpy := $(MESH_2X2) +TEST=numpy +CASES=dv/tests/cases
ARGS_top_target1 := +TEST=target1 +SCHED=rot
ARGS_top_target1_44 := +TEST=target1 +FMT=44 +SCHED=rot
ARGS_top_target2 := +TEST=target2 +SCHED=rot
ARGS_top_target1_ref := +TEST=target1 +SCHED=ref
ARGS_top_target1_44_ref := +TEST=target1 +FMT=44 +SCHED=ref
ARGS_top_target2_ref := +TEST=target2 +SCHED=ref
ARGS_top_reset := $(MESH_2X2) +TEST=reset
# The reset cycles at the ports again at 4x4, outside CI
TESTS += top_reset_4x4
BENCH_top_reset_4x4 := dv/tb/top/top.f
TOP_top_reset_4x4 := tb_top
ARGS_top_reset_4x4 := +TEST=reset
REGRESS_ONLY += top_reset_4x4
ARGS_top_errors := $(MESH_2X2) +TEST=errors
ARGS_top_skew := $(MESH_2X2) +TEST=skew
ARGS_top_dead := $(MESH_2X2) +TEST=dead
ARGS_top_backpressure := $(MESH_2X2) +TEST=backpressure
ARGS_top_random_state_a = $(MESH_2X2) +TEST=e2e $(call SIM_RANDOM_STATE,7,euf_top)
ARGS_top_random_state_b = $(MESH_2X2) +TEST=e2e $(call SIM_RANDOM_STATE,11,euf_top)

# CORNER CASES
CORNER_TESTS := top_commit_dead top_silent top_bad_ts top_commit_skew top_commit_add top_recycle
TESTS += $(CORNER_TESTS)
$(foreach t,$(CORNER_TESTS),$(eval BENCH_$(t) := dv/tb/top/top.f)$(eval TOP_$(t) := tb_top))
ARGS_top_commit_dead := $(MESH_2X2) +TEST=commit_dead
ARGS_top_silent := $(MESH_2X2) +TEST=silent
ARGS_top_bad_ts := $(MESH_2X2) +TEST=bad_ts
ARGS_top_commit_skew := $(MESH_2X2) +TEST=commit_skew
ARGS_top_commit_add := $(MESH_2X2) +TEST=commit_add
ARGS_top_recycle := +TEST=recycle

# DESIGN REVIEW CASES
REVIEW_TESTS := top_xeng_pause top_halt_resume top_dead_full
TESTS += $(REVIEW_TESTS)
$(foreach t,$(REVIEW_TESTS),$(eval BENCH_$(t) := dv/tb/top/top.f)$(eval TOP_$(t) := tb_top))
ARGS_top_xeng_pause := +TEST=xeng_pause +SCHED=ref
ARGS_top_halt_resume := $(MESH_2X2) +TEST=halt_resume
ARGS_top_dead_full := +TEST=dead_full +SCHED=ref

NUMPY_CASES := dv/tests/cases/numpy_e2e_a_ingress.hex
$(BUILD)/test/top_numpy.rc: $(NUMPY_CASES)
$(NUMPY_CASES): dv/scripts/gen_vectors.py
	python3 dv/scripts/gen_vectors.py --name numpy_e2e_a --out dv/tests/cases

# Further suites, one file per test group.
include $(sort $(wildcard dv/tests/suite_*.mk))
