# The pointer after a short frame, after a dropped last group and after short frames into a
# commit that drops sources. Each runs at 2x2 in make test and at 4x4 in make regress.
STREAM_TESTS := top_stream_short top_stream_last_drop top_stream_commit top_stream_commit_lto
STREAM_2X2_TESTS := $(STREAM_TESTS:%=%_2x2)
TESTS += $(STREAM_TESTS) $(STREAM_2X2_TESTS)
$(foreach t,$(STREAM_TESTS) $(STREAM_2X2_TESTS),$(eval BENCH_$(t) := dv/tb/top/top.f)$(eval TOP_$(t) := tb_top))
ARGS_top_stream_short := +TEST=stream_short
ARGS_top_stream_last_drop := +TEST=stream_last_drop
ARGS_top_stream_commit := +TEST=stream_commit +LTO=0
# The link timer on, with every dropped port still streaming
ARGS_top_stream_commit_lto := +TEST=stream_commit +LTO=300
$(foreach t,$(STREAM_TESTS),$(eval ARGS_$(t)_2x2 := $(MESH_2X2) $(ARGS_$(t))))
REGRESS_ONLY += $(STREAM_TESTS)

# A load from a halted fabric to one to four frames behind streams that went down, and layout
# changes against the last stream position of ports that went down, restarted behind or
# resynchronised outside the window. Each in 8+8 and 4+4 at 2x2 in make test and in 8+8 at 4x4
# in make regress. The layout changes after streams restarted behind groups that the staging
# still holds go from 4+4 to 8+8, and with +FMT=44 from 8+8 to 4+4.
NACK_TESTS := top_nack_after_down top_nack_after_down_2x2 top_nack_after_down_44_2x2 \
  top_nack_layout_position top_nack_layout_position_2x2 top_nack_layout_position_44_2x2 \
  top_nack_layout_restart top_nack_layout_restart_2x2 top_nack_layout_restart_44_2x2
TESTS += $(NACK_TESTS)
$(foreach t,$(NACK_TESTS),$(eval BENCH_$(t) := dv/tb/top/top.f)$(eval TOP_$(t) := tb_top))
ARGS_top_nack_after_down := +TEST=nack_after_down
ARGS_top_nack_after_down_2x2 := $(MESH_2X2) +TEST=nack_after_down
ARGS_top_nack_after_down_44_2x2 := $(MESH_2X2) +TEST=nack_after_down +FMT=44
ARGS_top_nack_layout_position := +TEST=nack_layout_position
ARGS_top_nack_layout_position_2x2 := $(MESH_2X2) +TEST=nack_layout_position
ARGS_top_nack_layout_position_44_2x2 := $(MESH_2X2) +TEST=nack_layout_position +FMT=44
ARGS_top_nack_layout_restart := +TEST=nack_layout_restart
ARGS_top_nack_layout_restart_2x2 := $(MESH_2X2) +TEST=nack_layout_restart
ARGS_top_nack_layout_restart_44_2x2 := $(MESH_2X2) +TEST=nack_layout_restart +FMT=44
REGRESS_ONLY += top_nack_after_down top_nack_layout_position top_nack_layout_restart

# The link timeout after frames of 1, 2, 3 and 9 beats that restart the stream of a down port,
# at 2x2 in make test. It fails (README, Known issues).
TESTS += top_link_down_short_2x2
BENCH_top_link_down_short_2x2 := dv/tb/top/top.f
TOP_top_link_down_short_2x2 := tb_top
ARGS_top_link_down_short_2x2 := $(MESH_2X2) +TEST=link_down_short
KNOWN_FAIL += top_link_down_short_2x2
