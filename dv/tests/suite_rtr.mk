# Router lookahead bypass: directed cases and random traffic with the bypass counted.

RTR_BYPASS_TESTS := rtr_la_free rtr_la_two rtr_la_vs_buf rtr_la_nocredit rtr_la_swap \
  rtr_la_local rtr_la_reset rtr_va_turn rtr_bypass_random
TESTS += $(RTR_BYPASS_TESTS)
$(foreach t,$(RTR_BYPASS_TESTS),$(eval BENCH_$(t) := dv/tb/rtr/rtr.f)$(eval TOP_$(t) := tb_rtr))
ARGS_rtr_la_free := +PATTERN=la_free +SEED=1
ARGS_rtr_la_two := +PATTERN=la_two +SEED=1
ARGS_rtr_la_vs_buf := +PATTERN=la_vs_buf +SEED=1
ARGS_rtr_la_nocredit := +PATTERN=la_nocredit +SEED=1
ARGS_rtr_la_swap := +PATTERN=la_swap +SEED=1
ARGS_rtr_la_local := +PATTERN=la_local +SEED=1
ARGS_rtr_la_reset := +PATTERN=la_reset +SEED=1
ARGS_rtr_va_turn := +PATTERN=va_turn +SEED=1
ARGS_rtr_bypass_random := +PATTERN=bypass_random +SEED=4

# Cells queued at one output from two inputs (queue), and from one input with cells for two
# outputs, one of which also takes another input's cells, with that output's link checked
# (queue_mixed) and with both links of three such cases checked (queue_mixed_both). Every link
# must carry a flit in every cycle from the first head to the last tail in which a flit for it
# waits in the router. In each case of queue_mixed_both the second output idles for five cycles
# near the end on the RTL, so that test is a known failure.
RTR_QUEUE_PATTERNS := queue queue_mixed queue_mixed_both
RTR_QUEUE_TESTS := $(RTR_QUEUE_PATTERNS:%=rtr_%)
TESTS += $(RTR_QUEUE_TESTS)
$(foreach t,$(RTR_QUEUE_TESTS),$(eval BENCH_$(t) := dv/tb/rtr/rtr.f)$(eval TOP_$(t) := tb_rtr))
$(foreach p,$(RTR_QUEUE_PATTERNS),$(eval ARGS_rtr_$(p) := +PATTERN=$(p) +SEED=1))
KNOWN_FAIL += rtr_queue_mixed_both

# Random traffic from a random start state of every router register
TESTS += rtr_random_state
BENCH_rtr_random_state := dv/tb/rtr/rtr.f
TOP_rtr_random_state := tb_rtr
ARGS_rtr_random_state = +PATTERN=bypass_random +SEED=5 $(call SIM_RANDOM_STATE,5,euf_rtr)

# A second random seed
TESTS += rtr_bypass_random_b
BENCH_rtr_bypass_random_b := dv/tb/rtr/rtr.f
TOP_rtr_bypass_random_b := tb_rtr
ARGS_rtr_bypass_random_b := +PATTERN=bypass_random +SEED=7

# The narrowest flit the specification allows
TESTS += rtr_bypass_random_w64
BENCH_rtr_bypass_random_w64 := dv/tb/rtr/rtr.f
TOP_rtr_bypass_random_w64 := tb_rtr
ARGS_rtr_bypass_random_w64 := -G FLIT_W=64 +PATTERN=bypass_random +SEED=4

# Beamformer forks: at the router of BF_TILE (its sixth output), and at routers beside it and
# two hops away, whose forks go out on a link to the north, west, east or south
RTR_FORK_PATTERNS := pairs free_path payload_la free_late hold bf_stall ahead vcs
RTR_FORK_TESTS := $(RTR_FORK_PATTERNS:%=rtr_fork_%) $(RTR_FORK_PATTERNS:%=rtr_fork_%_link) \
  rtr_fork_random rtr_fork_random_b rtr_fork_random_link rtr_fork_random_far \
  rtr_fork_random_east rtr_fork_random_south
TESTS += $(RTR_FORK_TESTS)
$(foreach t,$(RTR_FORK_TESTS),$(eval BENCH_$(t) := dv/tb/rtr/rtr_fork.f)$(eval TOP_$(t) := tb_rtr_fork))
RTR_FORK_AT_BF := -G RX=1 -G RY=1 -G HAS_BF=1 -G BF_X=1 -G BF_Y=1
RTR_FORK_BESIDE := -G RX=1 -G RY=2 -G HAS_BF=0 -G BF_X=1 -G BF_Y=1
RTR_FORK_FAR := -G RX=2 -G RY=2 -G HAS_BF=0 -G BF_X=1 -G BF_Y=1
RTR_FORK_EAST := -G RX=1 -G RY=1 -G HAS_BF=0 -G BF_X=2 -G BF_Y=2
RTR_FORK_SOUTH := -G RX=1 -G RY=1 -G HAS_BF=0 -G BF_X=1 -G BF_Y=3
$(foreach p,$(RTR_FORK_PATTERNS),$(eval ARGS_rtr_fork_$(p) := $(RTR_FORK_AT_BF) +PATTERN=$(p) +SEED=1))
$(foreach p,$(RTR_FORK_PATTERNS),$(eval ARGS_rtr_fork_$(p)_link := $(RTR_FORK_BESIDE) +PATTERN=$(p) +SEED=1))
ARGS_rtr_fork_random := $(RTR_FORK_AT_BF) +PATTERN=random +SEED=11
ARGS_rtr_fork_random_b := $(RTR_FORK_AT_BF) +PATTERN=random +SEED=12
ARGS_rtr_fork_random_link := $(RTR_FORK_BESIDE) +PATTERN=random +SEED=13
ARGS_rtr_fork_random_far := $(RTR_FORK_FAR) +PATTERN=random +SEED=14
ARGS_rtr_fork_random_east := $(RTR_FORK_EAST) +PATTERN=random +SEED=15
ARGS_rtr_fork_random_south := $(RTR_FORK_SOUTH) +PATTERN=random +SEED=16

# Heads waiting for one output leave oldest first: two heads of one input across cycles in
# which the input picks nothing, and heads of two inputs against the round-robin order
TESTS += rtr_head_order
BENCH_rtr_head_order := dv/tb/rtr/rtr.f
TOP_rtr_head_order := tb_rtr
ARGS_rtr_head_order := +PATTERN=head_order +SEED=1

# The two-input case of head_order at S, an output whose requests take the rank of their own
# route, where those of N take the rank for the output toward BF_TILE
TESTS += rtr_head_order_south
BENCH_rtr_head_order_south := dv/tb/rtr/rtr.f
TOP_rtr_head_order_south := tb_rtr
ARGS_rtr_head_order_south := +PATTERN=head_order_south +SEED=1

# Cases of the SA-O ranks and the SA-I hold (Design review, rows B-8 to B-12): a head picked in
# its arrival cycle against an older head (age_new_head), the class bounds against the wait
# counted from arrival (age_bound), a head whose output frees only while its input streams a
# held cell to another output (head_starve), a VN0 head against VN1 streams to its output from
# two other inputs (head_vn1), a top-class head of W against cells of E and L while W's own VN1
# flits are granted between the free VCs (vn1_pointer), and the SA-I hold of a forking cell
# whose branch toward BF_TILE bid and lost, against a later cell of the other VC of its input,
# at the router of BF_TILE (fork_hold_branch, and fork_hold_branch_young, where the branch is
# below the top class)
RTR_RANK_PATTERNS := age_new_head age_bound head_starve head_vn1 vn1_pointer
RTR_RANK_TESTS := $(RTR_RANK_PATTERNS:%=rtr_%)
TESTS += $(RTR_RANK_TESTS) rtr_fork_hold_branch rtr_fork_hold_branch_young
$(foreach t,$(RTR_RANK_TESTS),$(eval BENCH_$(t) := dv/tb/rtr/rtr.f)$(eval TOP_$(t) := tb_rtr))
$(foreach p,$(RTR_RANK_PATTERNS),$(eval ARGS_rtr_$(p) := +PATTERN=$(p) +SEED=1))
BENCH_rtr_fork_hold_branch := dv/tb/rtr/rtr_fork.f
TOP_rtr_fork_hold_branch := tb_rtr_fork
ARGS_rtr_fork_hold_branch := $(RTR_FORK_AT_BF) +PATTERN=hold_branch +SEED=1
BENCH_rtr_fork_hold_branch_young := dv/tb/rtr/rtr_fork.f
TOP_rtr_fork_hold_branch_young := tb_rtr_fork
ARGS_rtr_fork_hold_branch_young := $(RTR_FORK_AT_BF) +PATTERN=hold_branch_young +SEED=1
