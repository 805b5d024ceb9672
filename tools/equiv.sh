#!/bin/sh
# Proves a netlist equal to the RTL with eqcheck. Settings come from the environment:
# EQ_TOP, EQ_SOURCES, EQ_INCLUDES, EQ_PARAMS (name and value pairs), EQ_LIBS, EQ_BOXES,
# EQ_NETLIST, EQ_HINTS (a folder of inner stages, may be empty), EQ_DIR, and optionally
# EQ_BUDGET_S (wall seconds, 7200) and EQ_THREADS (4). Only exit 0 passes.
set -eu

dir=$(mkdir -p "$EQ_DIR" && cd "$EQ_DIR" && pwd -P)
mkdir -p "$dir/in"
cp "$EQ_NETLIST" "$dir/in/net.v"

# REFERENCE
set --
for inc in $EQ_INCLUDES; do set -- "$@" -I "$inc"; done
set -- "$@" $(printf '%s\n' $EQ_PARAMS | paste -d= - - | sed 's/^/-G /')
for lib in $EQ_LIBS; do set -- "$@" --lib "$lib"; done
for box in $EQ_BOXES; do set -- "$@" --blackbox "$box"; done
gatesyn ref --top "$EQ_TOP" --ignore-assertions --findings "$dir/in/ref.findings" \
  -o "$dir/in/ref.v" "$@" $EQ_SOURCES > "$dir/ref.log" 2>&1

# JOB
# Reads past the end of an array are x in the reference, which any value may stand for.
libs=$(printf "'%s', " $EQ_LIBS | sed 's/, $//')
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$EQ_TOP'"
  echo "verilog_design2_top: '$EQ_TOP'"
  echo "liberty_files: [$libs]"
  echo "mode: replace"
  echo "golden_x: dont_care"
  echo "coarse_cells: true"
  echo "clock: ['clk']"
  echo "budget_wall_s: ${EQ_BUDGET_S:-7200}"
  echo "threads: ${EQ_THREADS:-4}"
  echo "report_json: 'report.json'"
  echo "log_file: 'eqcheck.log'"
  if [ -n "${EQ_HINTS:-}" ]; then
    mkdir -p "$dir/in/hints"
    cp -r "$EQ_HINTS"/. "$dir/in/hints/"
    echo "hints: ['in/hints']"
  fi
} > "$dir/job.yaml"

cd "$dir"
status=0
eqcheck --config job.yaml > run.log 2>&1 || status=$?
tail -n 5 run.log
echo "equivalence of $EQ_NETLIST: exit $status"
exit $status
