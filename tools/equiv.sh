#!/usr/bin/env bash
# Equivalence of one unit netlist to its RTL

set -euo pipefail

if [ $# -lt 6 ]; then
  echo "usage: equiv.sh TOP NETLIST SYNTH_DIR WORK_DIR WALL_SECONDS LIBERTY..." >&2
  exit 2
fi
top=$1
netlist=$2
synth_dir=$3
work_dir=$4
wall=$5
shift 5
libraries=("$@")

fail() {
  echo "eqcheck: FAIL $top: $*"
  exit 1
}

# Check that every input is present
reference=$synth_dir/${top}_ref.v
findings=$synth_dir/${top}_ref.findings
for file in "$netlist" "$reference" "$findings" "$synth_dir/stages/hints.lec" "${libraries[@]}"; do
  test -f "$file" || fail "$file is missing"
done
command -v eqcheck > /dev/null || fail "eqcheck is not installed"

# Copy the inputs one folder below the working folder, which eqcheck asks for
rm -rf "$work_dir"
mkdir -p "$work_dir/in"
work_dir=$(realpath "$work_dir")
cp "$netlist" "$work_dir/in/net.v"
cp "$reference" "$work_dir/in/ref.v"
cp -r "$synth_dir/stages" "$work_dir/in/stages"

# An x of the RTL is a free choice only where the findings name one
golden_x=free
kinds=$(awk '$1 ~ /^(x|undriven|full_case|parallel_case)$/ {print $1}' "$findings" | sort -u | tr '\n' ' ')
if [ -n "$kinds" ]; then
  golden_x=dont_care
  echo "eqcheck: the RTL of $top has findings of kind $kinds, so its x is taken as any value"
  awk '$1 ~ /^(x|undriven|full_case|parallel_case)$/' "$findings" | head -20
fi

# Write the job, with the RAM macros defined by their Liberty files. The boxes
# file of the reference would define them for the two designs alone, and
# eqcheck would then leave out every stage, because the stages name them too.
{
  echo "input_paths:"
  echo "  - ['in/ref.v']"
  echo "  - ['in/net.v']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  printf "liberty_files: ["
  separator=""
  for library in "${libraries[@]}"; do
    printf "%s'%s'" "$separator" "$(realpath "$library")"
    separator=", "
  done
  echo "]"
  echo "mode: replace"
  echo "golden_x: $golden_x"
  echo "coarse_cells: true"
  echo "clock: ['clk']"
  echo "hints: ['in/stages']"
  echo "budget_wall_s: $wall"
  echo "threads: ${EQ_THREADS:-$(nproc)}"
  echo "report_json: report.json"
  echo "log_file: eqcheck.log"
} > "$work_dir/job.yaml"

# Run the check; only exit 0 is a proof
echo "eqcheck: $top, $(basename "$netlist") against the RTL in $work_dir"
cd "$work_dir"
status=0
timeout $((wall + 300)) eqcheck --config job.yaml > run.log 2>&1 || status=$?
grep -h "Verdict:" run.log | tail -1 || true

# Name a run that went without its stages
if grep -q "ladder left out" run.log; then
  echo "eqcheck: the stages of $top were left out of the search; see $work_dir/run.log"
fi
if [ $status -ne 0 ]; then
  case $status in
    1) fail "not equivalent; see $work_dir/run.log" ;;
    2) fail "no answer within the budget; see $work_dir/run.log" ;;
    124) fail "timed out after $((wall + 300)) s" ;;
    *) fail "eqcheck ended with status $status; see $work_dir/run.log" ;;
  esac
fi
grep -q "Verdict: EQUIVALENT" run.log || fail "status 0 without an EQUIVALENT verdict"
echo "eqcheck: PASS $top"
