# Target 3, the clock gates and the wake-ups.

POWER_TESTS := top_target3_bypass top_target3_bypass_44 top_target3_idle top_power_wake \
  top_test_en
TESTS += $(POWER_TESTS)
$(foreach t,$(POWER_TESTS),$(eval BENCH_$(t) := dv/tb/top/top.f)$(eval TOP_$(t) := tb_top))
ARGS_top_target3_bypass := +TEST=target3_bypass +SCHED=ref
ARGS_top_target3_bypass_44 := +TEST=target3_bypass +FMT=44 +SCHED=ref
ARGS_top_target3_idle := +TEST=target3_idle
ARGS_top_power_wake := +TEST=power_wake
ARGS_top_test_en := +TEST=e2e +TEST_EN=1
