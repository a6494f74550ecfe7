#!/usr/bin/env bash
# Equivalence of a netlist with its RTL or an earlier netlist

# Work folder, top, golden (a reference of gatesyn ref, or a netlist), candidate netlist, hints
# folder or -, then the Liberty files
set -u
work_dir=$1
top=$2
golden=$3
netlist=$4
hints=$5
shift 5
budget=${EQUIV_BUDGET_S:-1800}

# Stage the inputs one folder below the job, as the checker wants them
mkdir -p "$work_dir/eq"
stage() {
  if [ "$(realpath "$1")" != "$(realpath -m "$work_dir/eq/$2")" ]; then
    cp "$1" "$work_dir/eq/$2"
  fi
}
stage "$golden" golden.v
stage "$netlist" net.v
lib_list=$(printf "'%s', " "$@")

# Write the job; a reference of the RTL brings its black boxes and word-level cells
{
  echo "input_paths:"
  if [ -f "$golden.boxes" ]; then
    stage "$golden.boxes" golden.v.boxes
    echo "  - ['eq/golden.v', 'eq/golden.v.boxes']"
    echo "  - ['eq/net.v', 'eq/golden.v.boxes']"
    echo "coarse_cells: true"
  else
    echo "  - ['eq/golden.v']"
    echo "  - ['eq/net.v']"
  fi
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  echo "liberty_files: [${lib_list%, }]"
  echo "mode: replace"
  echo "golden_x: free"
  echo "clock: ['clk']"
  [ "$hints" != "-" ] && echo "hints: ['$hints']"
  echo "budget_wall_s: $budget"
  echo "report_json: 'equiv_report.json'"
  echo "log_file: 'equiv.log'"
} > "$work_dir/equiv_job.yaml"

# Run in the real folder, since the checker refuses paths through links
echo "equiv: $top, $(basename "$golden") against $netlist"
cd "$(realpath "$work_dir")" || exit 5
rm -f equiv_report.json
eqcheck --config equiv_job.yaml > equiv.out 2>&1
status=$?

# Take a proof only when the report of this run says so too
if [ $status -eq 0 ] && ! grep -q '"verdict":"EQUIVALENT"' equiv_report.json 2>/dev/null; then
  echo "equiv: $top exit 0 without an EQUIVALENT verdict in equiv_report.json"
  status=6
fi
grep -h 'Verdict' equiv.out | sed 's/.*Verdict: /equiv: verdict /' | cut -c1-160
case $status in
  0) echo "equiv: $top EQUIVALENT" ;;
  1) echo "equiv: $top NOT EQUIVALENT, see $work_dir/equiv.out" ;;
  *) echo "equiv: $top NO ANSWER (exit $status), see $work_dir/equiv.out" ;;
esac
exit $status
