#!/usr/bin/env bash
# Mutated unit against the original unit

# Mutated tree, unit name after ij2_, then the Liberty files with the macros last. With --verdicts
# first, only report whether both proofs of the last run in that tree ended EQUIVALENT.
set -u
verdicts_only=0
if [ "$1" = --verdicts ]; then
  verdicts_only=1
  shift
fi
tree=$(realpath "$1")
unit=$2
shift 2
top=ij2_$unit
synth_dir=$tree/build/synth/$top
work=$tree/build/mutant_equiv

# Read the verdicts of both reports, for a proof that was run again by hand
if [ $verdicts_only = 1 ]; then
  status=0
  for report in "$synth_dir/equiv_report.json" "$work/golden/equiv_report.json"; do
    verdict=$(python3 -c 'import json, sys; print(json.load(open(sys.argv[1])).get("verdict", ""))' \
      "$report" 2>/dev/null)
    echo "mutant-equiv: $report: ${verdict:-no verdict}"
    [ "$verdict" = EQUIVALENT ] || status=1
  done
  exit $status
fi
mkdir -p "$work/golden/eq"

# Synthesize the mutated unit; a missed clock does not matter here
echo "mutant-equiv: synthesizing the mutated $top"
make -C "$tree" --no-print-directory synth-unit-$unit SYNTH_THREADS=2 > "$work/synth.out" 2>&1
if [ ! -s "$synth_dir/$top.v" ] || [ ! -s "$synth_dir/eq/ref.v" ]; then
  echo "mutant-equiv: synthesis of the mutated $top wrote no netlist, see $work/synth.out"
  exit 2
fi

# Write the reference of the original unit, with the macros as boxes
includes=$(sed -n 's/^+incdir+/+incdir+/p' "rtl/$top.f" | sort -u)
sources=$(awk '
  function expand(path,   line) {
    while ((getline line < path) > 0) {
      if (line ~ /^-f /) expand(substr(line, 4))
      else if (line ~ /^rtl\// && line !~ /^rtl\/macros\// && !(line in seen)) { seen[line] = 1; print line }
    }
    close(path)
  }
  BEGIN { expand(ARGV[1]); exit }' "rtl/$top.f")
lib_words=()
for lib in "$@"; do
  lib_words+=(--lib "$lib")
done
if ! gatesyn ref --top "$top" "${lib_words[@]}" -o "$work/golden/eq/ref.v" \
    --findings "$work/golden/eq/ref.findings" $includes $sources > "$work/golden/ref.out" 2>&1; then
  echo "mutant-equiv: reference of the original $top failed, see $work/golden/ref.out"
  exit 2
fi

# Prove the mutated netlist against its own RTL, then against the original RTL
tools/equiv.sh "$synth_dir" "$top" "$synth_dir/eq/ref.v" "$synth_dir/$top.v" stages "$@" || exit $?
rm -rf "$work/golden/stages"
cp -r "$synth_dir/stages" "$work/golden/stages"
tools/equiv.sh "$work/golden" "$top" "$work/golden/eq/ref.v" "$synth_dir/$top.v" stages "$@"
