# RFI flagging and requantization at the egress: model, detection, force, zeroing, gain,
# masked sources, the last cell of a block and the NumPy vectors.

RFI_TESTS := top_rfi_model top_rfi_detect top_rfi_detect_2x2 top_rfi_detect_off \
  top_rfi_detect_44 top_rfi_force top_rfi_force_nodetect top_rfi_zero top_rfi_zero_rq \
  top_rfi_gain top_rfi_gain_half top_rfi_masked top_rfi_nosource top_rfi_last_cell \
  top_rfi_last_cell_dead top_rfi_numpy top_rfi_numpy_b \
  top_rfi_numpy_c
TESTS += $(RFI_TESTS)
$(foreach t,$(RFI_TESTS),$(eval BENCH_$(t) := dv/tb/top/top.f)$(eval TOP_$(t) := tb_top))
ARGS_top_rfi_model := $(MESH_2X2) +TEST=rfi_model
ARGS_top_rfi_detect := +TEST=rfi_detect
ARGS_top_rfi_detect_2x2 := $(MESH_2X2) +TEST=rfi_detect
ARGS_top_rfi_detect_off := $(MESH_2X2) +TEST=rfi_detect_off
ARGS_top_rfi_detect_44 := $(MESH_2X2) +TEST=rfi_detect +FMT=44
ARGS_top_rfi_force := $(MESH_2X2) +TEST=rfi_force
ARGS_top_rfi_force_nodetect := $(MESH_2X2) +TEST=rfi_force_nodetect
ARGS_top_rfi_zero := $(MESH_2X2) +TEST=rfi_zero
ARGS_top_rfi_zero_rq := $(MESH_2X2) +TEST=rfi_zero_rq
ARGS_top_rfi_gain := $(MESH_2X2) +TEST=rfi_gain
ARGS_top_rfi_gain_half := $(MESH_2X2) +TEST=rfi_gain_half
ARGS_top_rfi_masked := $(MESH_2X2) +TEST=rfi_masked
ARGS_top_rfi_nosource := $(MESH_2X2) +TEST=rfi_nosource
ARGS_top_rfi_last_cell := +TEST=rfi_last_cell
ARGS_top_rfi_last_cell_dead := +TEST=rfi_last_cell_dead
ARGS_top_rfi_numpy := $(MESH_2X2) +TEST=rfi_numpy +CASES=dv/tests/cases
ARGS_top_rfi_numpy_b := $(MESH_2X2) +TEST=rfi_numpy +WALK=numpy_rfi_b +CASES=dv/tests/cases
ARGS_top_rfi_numpy_c := $(MESH_2X2) +TEST=rfi_numpy +WALK=numpy_rfi_c +CASES=dv/tests/cases

# The NumPy vectors are made at build time in dv/tests/cases and are not committed.
RFI_NUMPY_CASES := $(foreach c,a b c,dv/tests/cases/numpy_rfi_$(c)_ingress.hex)
# Case a requantizes and zeroes the flagged blocks, case b flags them and passes the data, and
# case c zeroes the flagged blocks of a 4+4 stream.
$(BUILD)/test/top_rfi_numpy.rc: dv/tests/cases/numpy_rfi_a_ingress.hex
$(BUILD)/test/top_rfi_numpy_b.rc: dv/tests/cases/numpy_rfi_b_ingress.hex
$(BUILD)/test/top_rfi_numpy_c.rc: dv/tests/cases/numpy_rfi_c_ingress.hex
dv/tests/cases/numpy_rfi_a_ingress.hex: dv/scripts/gen_rfi_vectors.py
	python3 dv/scripts/gen_rfi_vectors.py --name numpy_rfi_a --out dv/tests/cases
dv/tests/cases/numpy_rfi_b_ingress.hex: dv/scripts/gen_rfi_vectors.py
	python3 dv/scripts/gen_rfi_vectors.py --name numpy_rfi_b --rq 0 --zero 0 --out dv/tests/cases
dv/tests/cases/numpy_rfi_c_ingress.hex: dv/scripts/gen_rfi_vectors.py
	python3 dv/scripts/gen_rfi_vectors.py --name numpy_rfi_c --fmt 1 --rq 0 --out dv/tests/cases
