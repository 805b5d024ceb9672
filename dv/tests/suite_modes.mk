# Run-time modes, commits under traffic and schedule tables, on the 4x4 array.

# Format, sources, egress ports and channels: a pairwise covering set, each at full rate.
MODE_TESTS := top_mode_88_16_16_1k top_mode_44_16_8_4k top_mode_88_8_8_8k top_mode_44_8_16_1k \
  top_mode_88_4_16_4k top_mode_44_4_8_8k
MODE_TESTS += top_mode_walk_a top_mode_walk_b top_mode_stall top_sched_reload top_sched_reset
MODE_TESTS += top_sched_reset_short
TESTS += $(MODE_TESTS)
$(foreach t,$(MODE_TESTS),$(eval BENCH_$(t) := dv/tb/top/top.f)$(eval TOP_$(t) := tb_top))
ARGS_top_mode_88_16_16_1k := +TEST=mode +FMT=88 +SOURCES=16 +EGRESS=16 +CHANNELS=1024 +FRAMES=2
ARGS_top_mode_44_16_8_4k := +TEST=mode +FMT=44 +SOURCES=16 +EGRESS=8 +CHANNELS=4096 +FRAMES=1
ARGS_top_mode_88_8_8_8k := +TEST=mode +FMT=88 +SOURCES=8 +EGRESS=8 +CHANNELS=8192 +FRAMES=1
ARGS_top_mode_44_8_16_1k := +TEST=mode +FMT=44 +SOURCES=8 +EGRESS=16 +CHANNELS=1024 +FRAMES=2
ARGS_top_mode_88_4_16_4k := +TEST=mode +FMT=88 +SOURCES=4 +EGRESS=16 +CHANNELS=4096 +FRAMES=1
ARGS_top_mode_44_4_8_8k := +TEST=mode +FMT=44 +SOURCES=4 +EGRESS=8 +CHANNELS=8192 +FRAMES=1

# Eight commits under traffic on two named seeds.
ARGS_top_mode_walk_a := +TEST=mode_walk +WALK=mode_walk_a
ARGS_top_mode_walk_b := +TEST=mode_walk +WALK=mode_walk_b

# A commit that lands while every X-engine is stopped.
ARGS_top_mode_stall := +TEST=mode_stall

ARGS_top_sched_reload := +TEST=sched_reload
ARGS_top_sched_reset := +TEST=sched_reset
ARGS_top_sched_reset_short := +TEST=sched_reset_short
