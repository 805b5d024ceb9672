# Tests aimed at the weaknesses that the known issues list.

# TOP LEVEL

WEAK_TESTS := top_window_reads top_window_reads_44 top_staging_wake top_mode_walk_wide \
  top_random_state_full
TESTS += $(WEAK_TESTS)
$(foreach t,$(WEAK_TESTS),$(eval BENCH_$(t) := dv/tb/top/top.f)$(eval TOP_$(t) := tb_top))

# Counters of every tile, the far corner most, read at full load with random X-engines.
ARGS_top_window_reads := +TEST=window_reads +SCHED=ref
ARGS_top_window_reads_44 := +TEST=window_reads +FMT=44 +SCHED=ref

# The staging of an idle tile woken by a commit after the pointer jumped while it was gated.
ARGS_top_staging_wake := +TEST=staging_wake

# Eight commits under traffic, two in a row at 8,192 channels. A frame of 8,192 channels
# lasts 69,633 cycles, so the walk runs at 2x2.
ARGS_top_mode_walk_wide := $(MESH_2X2) +TEST=mode_walk_wide +WALK=mode_walk_wide_a

# Random start state of the whole array, then full load. The simulator's seed is a number,
# which is taken from a readable name.
seed_of_name = $(shell printf '%s' '$(1)' | cksum | cut -d' ' -f1)
ARGS_top_random_state_full = +TEST=e2e \
  $(call SIM_RANDOM_STATE,$(call seed_of_name,random_state_full_load),euf_top)

# ROUTER
# A gated router input buffer woken by VN0 flits.
TESTS += rtr_gate_wake
BENCH_rtr_gate_wake := dv/tb/rtr/rtr.f
TOP_rtr_gate_wake := tb_rtr
ARGS_rtr_gate_wake := +PATTERN=gate_wake +SEED=1
