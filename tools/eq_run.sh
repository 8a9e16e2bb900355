#!/bin/sh
# One eqcheck job: a netlist against the reference written from its RTL

set -u
dir=$1
top=$2
netlist=$3
# folder of synthesize -stages, or none
stages=$4
libs=$5
# macros, compared at their pins
box_libs=$6
ref_options=$7
# the rest are the RTL sources of gatesyn ref
shift 7

EQ_BUDGET_S=${EQ_BUDGET_S:-1200}
EQ_THREADS=${EQ_THREADS:-2}

fail() {
  echo "ERROR none 0" > "$dir/result"
  echo "$1" > "$dir/error.txt"
  echo "equivalence $top: ERROR, $1" >&2
  exit 1
}

rm -rf "$dir"
mkdir -p "$dir/in"
test -f "$netlist" || fail "no netlist $netlist"

# eqcheck refuses paths through symbolic links and inputs in its own folder
dir=$(cd "$dir" && pwd -P)
cp "$netlist" "$dir/in/net.v"
if [ "$stages" != none ]; then
  test -f "$stages/ladder.txt" || fail "no stages in $stages"
  cp -r "$stages" "$dir/in/stages"
fi

# reference from the RTL
ref_libs=
for lib in $box_libs; do
  ref_libs="$ref_libs --lib $lib"
done
# shellcheck disable=SC2086
gatesyn ref --top "$top" $ref_libs $ref_options -o "$dir/in/ref.v" \
  --findings "$dir/findings.txt" "$@" > "$dir/ref.log" 2>&1 ||
  fail "gatesyn ref failed, see $dir/ref.log"

# Where the reference holds x (a read past the end of an array, a constant x),
# the job runs first with golden_x: free, under which the netlist must agree
# whatever the x holds. Only if that finds a difference does it run again
# with golden_x: dont_care, the tool's rule for such references, under which
# the x may take any value. The result line names the rule that decided.
x_findings=no
if grep -Eq '^(x|undriven|full_case|parallel_case) ' "$dir/findings.txt"; then
  x_findings=yes
fi
if grep -Eq '^(z|latch|stop) ' "$dir/findings.txt"; then
  fail "reference findings need a look, see $dir/findings.txt"
fi

quoted() {
  first=1
  printf '['
  for word in "$@"; do
    if [ $first -eq 0 ]; then printf ', '; fi
    printf "'%s'" "$word"
    first=0
  done
  printf ']'
}

# job file for one golden_x rule
write_job() {
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  # shellcheck disable=SC2086
  echo "liberty_files: $(quoted $libs $box_libs)"
  echo "mode: replace"
  echo "golden_x: $1"
  echo "coarse_cells: true"
  echo "clock: ['clk']"
  if [ "$stages" != none ]; then
    echo "hints: ['in/stages']"
  fi
  echo "threads: $EQ_THREADS"
  echo "budget_wall_s: $EQ_BUDGET_S"
  echo "report_json: report-$1.json"
  echo "log_file: eqcheck-$1.log"
}

run_job() {
  write_job "$1" > "$dir/job-$1.yaml"
  (cd "$dir" && eqcheck --config "job-$1.yaml" > "run-$1.log" 2>&1)
}

start=$(date +%s)
rule=free
run_job free
code=$?
if [ $code -eq 1 ] && [ $x_findings = yes ]; then
  rule="dont_care(free:not-equivalent)"
  run_job dont_care
  code=$?
fi
seconds=$(($(date +%s) - start))

# result line: verdict, exit code, wall time in seconds, golden_x rule
case $code in
  0) verdict=PROVED ;;
  1) verdict=FAILED ;;
  2) verdict=UNDECIDED ;;
  *) verdict=ERROR ;;
esac
echo "$verdict $code $seconds golden_x:$rule" > "$dir/result"
echo "equivalence $top: $verdict (exit $code) in $seconds s, golden_x: $rule"
[ $code -eq 0 ]
