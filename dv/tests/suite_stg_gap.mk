# Staging bench cases for arrivals in the cycle after a pointer move, and for the pointer-jump
# judgement with the staging clock off (doc/design_review.rst, rows S-10 to S-13).

# ONE CASE EACH, BOTH STAGING SIZES
STG_GAP_CASES := gap_backward gap_backward_flush gap_step gap_jump gap_gated_load gap_flush_first \
  gap_backward_full
STG_GAP_TESTS := $(STG_GAP_CASES:%=stg_%) $(STG_GAP_CASES:%=stg_%_small)
TESTS += $(STG_GAP_TESTS)
$(foreach t,$(STG_GAP_TESTS),$(eval BENCH_$(t) := dv/tb/stg/stg.f)$(eval TOP_$(t) := tb_stg))
$(foreach c,$(STG_GAP_CASES),$(eval ARGS_stg_$(c) := +CASE=$(c)))
$(foreach c,$(STG_GAP_CASES),$(eval ARGS_stg_$(c)_small := -G STG_BYTES=8192 +CASE=$(c)))
