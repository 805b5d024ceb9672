# Beamformer port: blocks and drops against the reference model, the targets with the port on
# and the design review rows B-1 to B-5. These need the port and its observation points in the
# top, and until then fail at their build.

BF_TESTS := top_bf_e2e_2x2 top_bf_e2e_e8_2x2 top_bf_nofork_2x2 top_bf_stall_2x2 top_bf_stall \
  top_bf_target1 top_bf_target1_44 top_bf_target1_o6 top_bf_target1_44_o22 top_bf_sweep \
  top_bf_sweep_44 top_bf_sweep_2x2 top_bf_sweep_44_2x2 top_bf_target2 top_bf_target2_o2 \
  top_bf_target2_o0 top_bf_target2_o6 top_bf_target2_o10 top_bf_target2_44_o16 \
  top_bf_target2_44_o18 top_bf_target2_44_o22 top_bf_target2_44_o26 top_bf_target3 \
  top_bf_commits_2x2 top_bf_reset_2x2
TESTS += $(BF_TESTS)
$(foreach t,$(BF_TESTS),$(eval BENCH_$(t) := dv/tb/top/top.f)$(eval TOP_$(t) := tb_top))
ARGS_top_bf_e2e_2x2 := $(MESH_2X2) +TEST=bf_e2e
ARGS_top_bf_e2e_e8_2x2 := $(MESH_2X2) +TEST=bf_e2e +SOURCES=2 +EGRESS=2
ARGS_top_bf_nofork_2x2 := $(MESH_2X2) +TEST=bf_nofork
ARGS_top_bf_stall_2x2 := $(MESH_2X2) +TEST=bf_stall
ARGS_top_bf_stall := +TEST=bf_stall +SCHED=ref
ARGS_top_bf_target1 := +TEST=bf_target1 +SCHED=ref
ARGS_top_bf_target1_44 := +TEST=bf_target1 +FMT=44 +SCHED=ref
ARGS_top_bf_target1_o6 := +TEST=bf_target1 +BF_OFFSET=6 +SCHED=ref
ARGS_top_bf_target1_44_o22 := +TEST=bf_target1 +FMT=44 +BF_OFFSET=22 +SCHED=ref
ARGS_top_bf_sweep := +TEST=bf_sweep +SCHED=ref
ARGS_top_bf_sweep_44 := +TEST=bf_sweep +FMT=44 +SCHED=ref
ARGS_top_bf_sweep_2x2 := $(MESH_2X2) +TEST=bf_sweep
ARGS_top_bf_sweep_44_2x2 := $(MESH_2X2) +TEST=bf_sweep +FMT=44
ARGS_top_bf_target2 := +TEST=bf_target2 +SCHED=ref
ARGS_top_bf_target2_o2 := +TEST=bf_target2 +BF_OFFSET=2 +SCHED=ref
ARGS_top_bf_target2_o0 := +TEST=bf_target2 +BF_OFFSET=0 +SCHED=ref
ARGS_top_bf_target2_o6 := +TEST=bf_target2 +BF_OFFSET=6 +SCHED=ref
ARGS_top_bf_target2_o10 := +TEST=bf_target2 +BF_OFFSET=10 +SCHED=ref
ARGS_top_bf_target2_44_o16 := +TEST=bf_target2 +FMT=44 +BF_OFFSET=16 +SCHED=ref
ARGS_top_bf_target2_44_o18 := +TEST=bf_target2 +FMT=44 +BF_OFFSET=18 +SCHED=ref
ARGS_top_bf_target2_44_o22 := +TEST=bf_target2 +FMT=44 +BF_OFFSET=22 +SCHED=ref
ARGS_top_bf_target2_44_o26 := +TEST=bf_target2 +FMT=44 +BF_OFFSET=26 +SCHED=ref
ARGS_top_bf_target3 := +TEST=bf_target3
ARGS_top_bf_commits_2x2 := $(MESH_2X2) +TEST=bf_commits
ARGS_top_bf_reset_2x2 := $(MESH_2X2) +TEST=bf_reset

# The full target 1 window runs in make test at offset 5 in both formats, and the sweep of every
# offset at 2x2 in 4+4. The full target 2 window runs in make test at offsets 5 and 2 in 8+8. The
# target 1 windows at offsets 6 and 22, the target 2 windows at offsets 0, 6 and 10 in 8+8 and
# 16, 18, 22 and 26 in 4+4, and the 4x4 sweeps, which take 32 frames and more than half an hour
# of run time together, run in make regress.
REGRESS_ONLY += top_bf_target1_o6 top_bf_target1_44_o22 top_bf_sweep top_bf_sweep_44 \
  top_bf_sweep_2x2 top_bf_target2_o0 top_bf_target2_o6 top_bf_target2_o10 top_bf_target2_44_o16 \
  top_bf_target2_44_o18 top_bf_target2_44_o22 top_bf_target2_44_o26

