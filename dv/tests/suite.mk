# Test suite: bench file lists, tops and plusargs per test.

TESTS :=
KNOWN_FAIL :=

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

# EJECTOR AND SEQUENCER
TESTS += ejc_a ejc_b
BENCH_ejc_a := dv/tb/ejc/ejc.f
TOP_ejc_a := tb_ejc
ARGS_ejc_a :=
BENCH_ejc_b := dv/tb/ejc/ejc.f
TOP_ejc_b := tb_ejc
ARGS_ejc_b :=
SEED_ejc_b := 2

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
