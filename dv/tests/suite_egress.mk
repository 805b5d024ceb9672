# Egress path: X-engine ready that toggles every cycle.
EGRESS_TESTS := top_egress_toggle_2x2 top_egress_toggle_44_2x2
TESTS += $(EGRESS_TESTS)
$(foreach t,$(EGRESS_TESTS),$(eval BENCH_$(t) := dv/tb/top/top.f)$(eval TOP_$(t) := tb_top))
ARGS_top_egress_toggle_2x2 := $(MESH_2X2) +TEST=egress_toggle
ARGS_top_egress_toggle_44_2x2 := $(MESH_2X2) +TEST=egress_toggle +FMT=44
