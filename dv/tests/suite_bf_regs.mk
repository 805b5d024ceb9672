# Beamformer selection registers, their place in the committed configuration and the new tile
# counters, from the register side.

BF_REGS_TESTS := top_bf_regs top_bf_regs_2x2
TESTS += $(BF_REGS_TESTS)
$(foreach t,$(BF_REGS_TESTS),$(eval BENCH_$(t) := dv/tb/top/top.f)$(eval TOP_$(t) := tb_top))
ARGS_top_bf_regs := +TEST=bf_regs
ARGS_top_bf_regs_2x2 := $(MESH_2X2) +TEST=bf_regs

# The register map and the selection are read at every tile by the same task at both sizes, so
# top_bf_regs_2x2 runs it in make test.
REGRESS_ONLY += top_bf_regs
