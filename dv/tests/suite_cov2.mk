# Cases written for coverage points of the injector, router, ejector, sequencer, mode,
# control and tile units that the other tests reached only from a random start state.

# A commit that halves the frame while the pointer is beyond the new frame's end.
TESTS += mode_shrink_behind
BENCH_mode_shrink_behind := dv/tb/mode/mode.f
TOP_mode_shrink_behind := tb_mode
ARGS_mode_shrink_behind := +SHRINK_BEHIND
