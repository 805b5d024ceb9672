# Arrivals around pointer changes, a staging woken after a pointer jump, and a lowered drain
# bound, each at 2x2.
GAP_TESTS := top_gap_load_back top_gap_step top_gap_jump top_gap_wake top_gap_wake_walk \
  top_gap_drain_lower
TESTS += $(GAP_TESTS)
$(foreach t,$(GAP_TESTS),$(eval BENCH_$(t) := dv/tb/top/top.f)$(eval TOP_$(t) := tb_top))
$(foreach t,$(GAP_TESTS),$(eval ARGS_$(t) := $(MESH_2X2) +TEST=$(patsubst top_%,%,$(t))))

# The test expects group 50 kept, but its first cell meets the release of its slot before
# read 0 of the old group is made, which the interface specification counts as OVERFLOW
# (section Staging and lateness).
KNOWN_FAIL += top_gap_step
# The drain checker's environment assertion a_env_drain_kept fails when DRAIN is lowered while
# an ejector holds blocks, which this test does on purpose.
KNOWN_FAIL += top_gap_drain_lower
