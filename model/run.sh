#!/bin/sh
# Model-check the barrier, router and forking router protocols. Exits nonzero on any error,
# failed property or run that does not finish within its time limit.
# MODEL_ONLY=prefix runs only the runs whose names start with it.
set -u
here=$(cd "$(dirname "$0")" && pwd)
work=${1:-${MODEL_WORK:-$(mktemp -d)}}
limit=${MODEL_LIMIT:-280}
threads=${MODEL_THREADS:-0}
only=${MODEL_ONLY:-}
status=0
mkdir -p "$work"

# name  file  then constant overrides as NAME=VALUE
check() {
    name=$1
    file=$2
    shift 2
    case "$name" in "$only"*) ;; *) return ;; esac
    src="$work/$name.m"
    cp "$here/$file" "$src"
    for kv in "$@"; do
        key=${kv%%=*}
        val=${kv#*=}
        grep -q "^  $key: " "$src" || { echo "$name: no constant $key"; status=1; return; }
        sed -i "s/^  $key: [^;]*;/  $key: $val;/" "$src"
    done
    start=$(date +%s)
    if ! rumur --threads "$threads" --deadlock-detection stuttering --output "$work/$name.c" "$src" \
        > "$work/$name.gen.log" 2>&1; then
        echo "$name: FAIL (model does not translate, see $work/$name.gen.log)"
        status=1
        return
    fi
    if ! cc -O2 -mcx16 -o "$work/$name" "$work/$name.c" -lpthread; then
        echo "$name: FAIL (verifier does not compile)"
        status=1
        return
    fi
    timeout "$limit" "$work/$name" > "$work/$name.log" 2>&1
    rc=$?
    secs=$(( $(date +%s) - start ))
    states=$(sed -n 's/^[[:space:]]*\([0-9]*\) states, .*/\1/p' "$work/$name.log" | tail -n 1)
    if [ "$rc" -eq 124 ]; then
        echo "$name: FAIL (did not finish in ${limit} s)"
        status=1
    elif [ "$rc" -ne 0 ] || ! grep -q "No error found" "$work/$name.log"; then
        echo "$name: FAIL (${states:-?} states, ${secs} s, see $work/$name.log)"
        grep -m 3 -iE "error|failed|assert" "$work/$name.log" | sed 's/^/    /'
        status=1
    else
        echo "$name: pass (${states} states, ${secs} s)"
    fi
}

# name  file  pattern  then constant overrides: the run must report the pattern
expect_fail() {
    name=$1
    file=$2
    pattern=$3
    shift 3
    case "$name" in "$only"*) ;; *) return ;; esac
    saved=$status
    check "$name" "$file" "$@" > "$work/$name.result"
    status=$saved
    if grep -q "$pattern" "$work/$name.log"; then
        echo "$name: counterexample found as expected ($pattern)"
    else
        cat "$work/$name.result"
        echo "$name: FAIL (expected counterexample \"$pattern\" not found)"
        status=1
    fi
}

# BARRIER
check barrier_faults barrier.m COMMITS=0 HALTS=1 DEATHS=1 GAPS=1
check barrier_shrink_dead barrier.m S0=2 E0=2 CS=1 CE=2 COMMITS=1 HALTS=0 DEATHS=1 GAPS=0
check barrier_egress_half barrier.m S0=2 E0=2 CS=2 CE=1 COMMITS=1 HALTS=0 DEATHS=0 GAPS=1
check barrier_egress_full barrier.m S0=2 E0=1 CS=2 CE=2 COMMITS=1 HALTS=0 DEATHS=0 GAPS=1
check barrier_grow barrier.m S0=1 E0=2 CS=2 CE=2 COMMITS=1 HALTS=0 DEATHS=1 GAPS=0
check barrier_halt_resume barrier.m S0=2 E0=2 CS=2 CE=2 COMMITS=1 HALTS=1 DEATHS=0 GAPS=0

# BARRIER, rules the design review rejected
expect_fail barrier_old_done barrier.m "deadlock" S0=2 E0=2 CS=1 CE=2 COMMITS=1 HALTS=0 DEATHS=1 GAPS=0 OLD_DONE=true
expect_fail barrier_busy_pend barrier.m "ejector ring overrun" S0=2 E0=1 CS=2 CE=2 COMMITS=1 HALTS=0 DEATHS=0 GAPS=0 BUSY_PEND=true

# ROUTER
check router_vc router_vc.m
expect_fail router_vc_weak router_vc.m "out of order" WEAK_BYPASS=true
expect_fail router_vc_no_hold router_vc.m "not free" NO_HOLD=true

# FORKING ROUTER
check router_fork router_fork.m NV=1
check router_fork_vc2 router_fork.m NF=2 D=3 D2=3

# FORKING ROUTER, rules the plan rejects or that the fork must keep
expect_fail router_fork_free_one router_fork.m "flit lost, duplicated or out of order" NV=1 FREE_ON_ONE=true
expect_fail router_fork_bypass router_fork.m "cell lost on a branch" NV=1 FORK_BYPASS=true
expect_fail router_fork_weak router_fork.m "does not fork" NV=1 WEAK_BYPASS=true
expect_fail router_fork_no_hold router_fork.m "not free" NV=1 NO_HOLD=true
expect_fail router_fork_bf_stall router_fork.m "liveness property" NV=1 STALL_BF=true

exit $status
