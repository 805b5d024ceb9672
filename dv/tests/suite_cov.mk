# Ingress and staging cases for lines and branches that the other tests leave unreached.

# ONE CASE EACH, BOTH STAGING SIZES
STG_COV_CASES := timer_off hunt_header refill_lost refill_abort view_end_refill
STG_COV_TESTS := $(STG_COV_CASES:%=stg_%) $(STG_COV_CASES:%=stg_%_small)
TESTS += $(STG_COV_TESTS)
$(foreach t,$(STG_COV_TESTS),$(eval BENCH_$(t) := dv/tb/stg/stg.f)$(eval TOP_$(t) := tb_stg))
$(foreach c,$(STG_COV_CASES),$(eval ARGS_stg_$(c) := +CASE=$(c)))
$(foreach c,$(STG_COV_CASES),$(eval ARGS_stg_$(c)_small := -G STG_BYTES=8192 +CASE=$(c)))
