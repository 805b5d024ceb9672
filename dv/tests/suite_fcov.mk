# Cases written for functional cover points that the other tests left missed.

COVER_CASE_TESTS := top_drain_short top_drain_short_s1 top_dead_two top_apb_refusals \
  top_commit_stall_small top_mode_steps_small
TESTS += $(COVER_CASE_TESTS)
$(foreach t,$(COVER_CASE_TESTS),$(eval BENCH_$(t) := dv/tb/top/top.f)$(eval TOP_$(t) := tb_top))

# A drain bound of zero, with all sources and with one source, so that whole blocks go masked.
ARGS_top_drain_short := $(MESH_2X2) +TEST=drain_short
ARGS_top_drain_short_s1 := $(MESH_2X2) +TEST=drain_short +SOURCES=1

# Two sources down in one frame, so that blocks lack more than one source.
ARGS_top_dead_two := $(MESH_2X2) +TEST=dead_two

# Every refusal of the register map under traffic.
ARGS_top_apb_refusals := $(MESH_2X2) +TEST=apb_refusals

# A commit of format, sources, egress ports, channels and schedule that lands in an X-engine stall.
ARGS_top_commit_stall_small := $(MESH_2X2) +TEST=commit_stall_small

# Every combination of format, sources and egress ports, one frame each, and 8,192 channels.
ARGS_top_mode_steps_small := $(MESH_2X2) +TEST=mode_steps_small

# The halt and resume case on two more skew seeds, each a chance for an arrival to free a stale
# slot ahead of the scrubber.
HALT_COVER_TESTS := top_halt_resume_b top_halt_resume_c
TESTS += $(HALT_COVER_TESTS)
$(foreach t,$(HALT_COVER_TESTS),$(eval BENCH_$(t) := dv/tb/top/top.f)$(eval TOP_$(t) := tb_top))
ARGS_top_halt_resume_b := $(MESH_2X2) +TEST=halt_resume
SEED_top_halt_resume_b := 2
ARGS_top_halt_resume_c := $(MESH_2X2) +TEST=halt_resume
SEED_top_halt_resume_c := 3

# A pointer load timed against the group starts, for a stale slot freed by an arrival.
TESTS += top_stale_arrival
BENCH_top_stale_arrival := dv/tb/top/top.f
TOP_top_stale_arrival := tb_top
ARGS_top_stale_arrival := $(MESH_2X2) +TEST=stale_arrival
