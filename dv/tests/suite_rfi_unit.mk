# Unit benches of the egress requantizer.

TESTS += requant_a requant_b
BENCH_requant_a := dv/tb/requant/requant.f
TOP_requant_a := tb_requant
ARGS_requant_a :=
BENCH_requant_b := dv/tb/requant/requant.f
TOP_requant_b := tb_requant
ARGS_requant_b :=
SEED_requant_b := 2
