# RFI flagging and requantization: targets with the new units on, egress latency, commits,
# resets, table races and registers, on the 4x4 array unless named otherwise.

RFI_CTL_TESTS := top_rfi_target1 top_rfi_target1_detect top_rfi_target1_detect_44 \
  top_rfi_target2 top_rfi_target3_idle top_rfi_latency top_rfi_commit_modes top_rfi_reset \
  top_rfi_table_race top_rfi_write_windows_2x2 top_rfi_regs top_rfi_regs_2x2 top_rfi_counters_irq
TESTS += $(RFI_CTL_TESTS)
$(foreach t,$(RFI_CTL_TESTS),$(eval BENCH_$(t) := dv/tb/top/top.f)$(eval TOP_$(t) := tb_top))
ARGS_top_rfi_target1 := +TEST=rfi_target1
ARGS_top_rfi_target1_detect := +TEST=rfi_target1_detect
ARGS_top_rfi_target1_detect_44 := +TEST=rfi_target1_detect +FMT=44
ARGS_top_rfi_target2 := +TEST=rfi_target2
ARGS_top_rfi_target3_idle := +TEST=rfi_target3_idle
ARGS_top_rfi_latency := +TEST=rfi_latency
ARGS_top_rfi_commit_modes := +TEST=rfi_commit_modes
ARGS_top_rfi_reset := +TEST=rfi_reset
ARGS_top_rfi_table_race := +TEST=rfi_table_race
ARGS_top_rfi_write_windows_2x2 := $(MESH_2X2) +TEST=rfi_write_windows
ARGS_top_rfi_regs := +TEST=rfi_regs
ARGS_top_rfi_regs_2x2 := $(MESH_2X2) +TEST=rfi_regs
ARGS_top_rfi_counters_irq := +TEST=rfi_counters_irq
