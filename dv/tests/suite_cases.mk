# CORNER CASES AT FULL SIZE
# Every case runs on the 4x4 array at full load with the reference schedule.
CASE_TESTS := top_dead_midcell top_hdr_backward top_hdr_dup top_hdr_gap top_hdr_flip \
  top_hdr_short top_hdr_long top_commit_halve top_xeng_stall_reads top_xeng_stall_long \
  top_target4_skew top_skew_past top_late_groups
TESTS += $(CASE_TESTS)
$(foreach t,$(CASE_TESTS),$(eval BENCH_$(t) := dv/tb/top/top.f)$(eval TOP_$(t) := tb_top))
$(foreach t,$(CASE_TESTS),$(eval ARGS_$(t) := +TEST=$(patsubst top_%,%,$(t)) +SCHED=ref))
