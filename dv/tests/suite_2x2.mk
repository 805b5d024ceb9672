# 2x2 forms of 4x4 tests whose behaviour does not depend on the array size. Each runs the task
# of its 4x4 form in make test, and the 4x4 form runs in make regress only.

# END TO END
# The 4x4 end-to-end test has its 2x2 form in top_e2e_2x2.
TESTS += top_test_en_2x2
BENCH_top_test_en_2x2 := dv/tb/top/top.f
TOP_top_test_en_2x2 := tb_top
ARGS_top_test_en_2x2 := $(MESH_2X2) +TEST=e2e +TEST_EN=1
REGRESS_ONLY += top_e2e top_test_en

# CORNER CASES
# The reference schedule exists at 4x4 only, so the 2x2 forms run on the reset schedule. The
# ports that the 4x4 cases name map onto the four ports of the 2x2 array in the task.
CASE_2X2_CASES := dead_midcell hdr_backward hdr_dup hdr_gap hdr_flip hdr_short hdr_long \
  commit_halve skew_past late_groups
CASE_2X2_TESTS := $(CASE_2X2_CASES:%=top_%_2x2)
TESTS += $(CASE_2X2_TESTS)
$(foreach t,$(CASE_2X2_TESTS),$(eval BENCH_$(t) := dv/tb/top/top.f)$(eval TOP_$(t) := tb_top))
$(foreach c,$(CASE_2X2_CASES),$(eval ARGS_top_$(c)_2x2 := $(MESH_2X2) +TEST=$(c)))
REGRESS_ONLY += $(CASE_2X2_CASES:%=top_%)

# RUN-TIME MODES
# The same codes at 2x2: sources P, P/2 and P/4 are 4, 2 and 1, egress ports P and P/2 are 4
# and 2. The mode tables there are the rotation, the reset schedule of that array.
MODE_2X2_TESTS := top_mode_88_16_16_1k_2x2 top_mode_44_16_8_4k_2x2 top_mode_88_8_8_8k_2x2 \
  top_mode_44_8_16_1k_2x2 top_mode_88_4_16_4k_2x2 top_mode_44_4_8_8k_2x2 \
  top_mode_walk_a_2x2 top_mode_walk_b_2x2 top_mode_stall_2x2
TESTS += $(MODE_2X2_TESTS)
$(foreach t,$(MODE_2X2_TESTS),$(eval BENCH_$(t) := dv/tb/top/top.f)$(eval TOP_$(t) := tb_top))
ARGS_top_mode_88_16_16_1k_2x2 := $(MESH_2X2) +TEST=mode +FMT=88 +SOURCES=4 +EGRESS=4 \
  +CHANNELS=1024 +FRAMES=2
ARGS_top_mode_44_16_8_4k_2x2 := $(MESH_2X2) +TEST=mode +FMT=44 +SOURCES=4 +EGRESS=2 \
  +CHANNELS=4096 +FRAMES=1
ARGS_top_mode_88_8_8_8k_2x2 := $(MESH_2X2) +TEST=mode +FMT=88 +SOURCES=2 +EGRESS=2 \
  +CHANNELS=8192 +FRAMES=1
ARGS_top_mode_44_8_16_1k_2x2 := $(MESH_2X2) +TEST=mode +FMT=44 +SOURCES=2 +EGRESS=4 \
  +CHANNELS=1024 +FRAMES=2
ARGS_top_mode_88_4_16_4k_2x2 := $(MESH_2X2) +TEST=mode +FMT=88 +SOURCES=1 +EGRESS=4 \
  +CHANNELS=4096 +FRAMES=1
ARGS_top_mode_44_4_8_8k_2x2 := $(MESH_2X2) +TEST=mode +FMT=44 +SOURCES=1 +EGRESS=2 \
  +CHANNELS=8192 +FRAMES=1
ARGS_top_mode_walk_a_2x2 := $(MESH_2X2) +TEST=mode_walk +WALK=mode_walk_a
ARGS_top_mode_walk_b_2x2 := $(MESH_2X2) +TEST=mode_walk +WALK=mode_walk_b
ARGS_top_mode_stall_2x2 := $(MESH_2X2) +TEST=mode_stall
REGRESS_ONLY += top_mode_88_16_16_1k top_mode_44_16_8_4k top_mode_88_8_8_8k top_mode_44_8_16_1k \
  top_mode_88_4_16_4k top_mode_44_4_8_8k top_mode_walk_a top_mode_walk_b top_mode_stall

# RFI FLAGGING AND REQUANTIZATION
# top_rfi_detect, top_rfi_regs and top_rfi_random have their 2x2 forms in the RFI suites.
RFI_2X2_TESTS := top_rfi_counters_irq_2x2 top_rfi_commit_modes_2x2
TESTS += $(RFI_2X2_TESTS)
$(foreach t,$(RFI_2X2_TESTS),$(eval BENCH_$(t) := dv/tb/top/top.f)$(eval TOP_$(t) := tb_top))
ARGS_top_rfi_counters_irq_2x2 := $(MESH_2X2) +TEST=rfi_counters_irq
ARGS_top_rfi_commit_modes_2x2 := $(MESH_2X2) +TEST=rfi_commit_modes
REGRESS_ONLY += top_rfi_detect top_rfi_regs top_rfi_random top_rfi_counters_irq top_rfi_commit_modes

# COVERED AT 4X4 IN MAKE TEST
# Targets 1 and 2 are measured on the reference schedule in make test, and the rotation schedule
# is the reset schedule of every 2x2 test. The 4+4 window reads cross the same VN1 paths as the
# 8+8 ones of top_window_reads, and the random start state runs at 2x2 in top_random_state_a and
# top_random_state_b.
REGRESS_ONLY += top_target1 top_target1_44 top_target2 top_window_reads_44 top_random_state_full
