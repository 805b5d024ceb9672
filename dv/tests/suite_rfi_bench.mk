# Power detector, channel table and decisions of the RFI unit, at P = 16 and at P = 4. Random
# streams take their seed from the name in SEED_NAME.
RFI_CASES := acc_clear_add cells late decisions table reset random
RFI_BENCH_TESTS := $(foreach c,$(RFI_CASES),rfi_$(c) rfi_$(c)_p4) rfi_random_b
TESTS += $(RFI_BENCH_TESTS)
$(foreach t,$(RFI_BENCH_TESTS),$(eval BENCH_$(t) := dv/tb/rfi/rfi.f)$(eval TOP_$(t) := tb_rfi))
$(foreach c,$(RFI_CASES),$(eval ARGS_rfi_$(c) := +TEST=$(c) +SEED_NAME=rfi_$(c)))
$(foreach c,$(RFI_CASES),$(eval ARGS_rfi_$(c)_p4 := -G P=4 +TEST=$(c) +SEED_NAME=rfi_$(c)_p4))
ARGS_rfi_random_b := +TEST=random +SEED_NAME=rfi_random_long +ROUNDS=200

# Unknown values on every field of an idle tap, release or request
TESTS += rfi_random_idle_x rfi_random_idle_x_p4
$(foreach t,rfi_random_idle_x rfi_random_idle_x_p4,$(eval BENCH_$(t) := dv/tb/rfi/rfi.f)$(eval TOP_$(t) := tb_rfi))
ARGS_rfi_random_idle_x := +TEST=random +IDLE_X +SEED_NAME=rfi_random_idle_x
ARGS_rfi_random_idle_x_p4 := -G P=4 +TEST=random +IDLE_X +SEED_NAME=rfi_random_idle_x_p4

# A release of a block past the accumulators while an add of the block with the same low index
# bits is pending. Only P = 16 has such blocks.
TESTS += rfi_past_block
BENCH_rfi_past_block := dv/tb/rfi/rfi.f
TOP_rfi_past_block := tb_rfi
ARGS_rfi_past_block := +TEST=past_block +SEED_NAME=rfi_past_block
