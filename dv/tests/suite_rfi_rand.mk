# RFI flagging and requantization: release-to-header latency at 8 and 16 sources, and random
# tables, commits of rq, detect and zero, tones and X-engine backpressure on named seeds.

RFI_RAND_TESTS := top_rfi_latency_s8 top_rfi_latency_s16 top_rfi_random top_rfi_random_2x2
TESTS += $(RFI_RAND_TESTS)
$(foreach t,$(RFI_RAND_TESTS),$(eval BENCH_$(t) := dv/tb/top/top.f)$(eval TOP_$(t) := tb_top))
ARGS_top_rfi_latency_s8 := +TEST=rfi_latency_s8
ARGS_top_rfi_latency_s16 := +TEST=rfi_latency_s16
ARGS_top_rfi_random := +TEST=rfi_random +SEED_NAME=top_rfi_random_4x4
ARGS_top_rfi_random_2x2 := $(MESH_2X2) +TEST=rfi_random +SEED_NAME=top_rfi_random_2x2
