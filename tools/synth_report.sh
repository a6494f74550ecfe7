#!/usr/bin/env bash
# Synthesis result of one block

set -u
out_dir=$1
top=$(basename "$out_dir")
log=$out_dir.log

# Take the layout estimate of the run
result=$(grep -h '\[FLOW-040\]' "$log" | tail -1)
if [ -z "$result" ]; then
  echo "synth: $top FAILED, no result in $log"
  grep -h -E 'ERROR|Error' "$log" | head -5
  exit 1
fi
cells=$(sed -n 's/.*\] \([0-9]*\) cells.*/\1/p' <<<"$result")
registers=$(sed -n 's/.* \([0-9]*\) of them registers.*/\1/p' <<<"$result")
area=$(sed -n 's/.*area \([0-9.]*\);.*/\1/p' <<<"$result")
spare=$(sed -n 's/.*is met with \([0-9]*\) ps to spare.*/\1/p' <<<"$result")
ideal=$(sed -n 's/^worst slack //p' "$out_dir/results.txt")
path=$(grep -h '\[FLOW-046\]' "$log" | tail -1 | sed -n 's/.*latest path runs \(from .* to [^;]*\);.*/\1/p')

# Every bit of a voted copy must keep a flop of its own, and every block holds voted copies
if [ ! -s "$out_dir/registers.tsv" ]; then
  echo "synth: $top FAILED, no register record $out_dir/registers.tsv"
  exit 1
fi
copies=$(awk -F'\t' '$1 ~ /copy_[abc]_q/' "$out_dir/registers.tsv" | wc -l)
copies_lost=$(awk -F'\t' '$1 ~ /copy_[abc]_q/ && $2 != "kept"' "$out_dir/registers.tsv" | wc -l)
copy_cells=$(awk -F'\t' '$1 ~ /copy_[abc]_q/ && $2 == "kept" {print $3}' "$out_dir/registers.tsv" | sort -u | wc -l)

# Print the figures
printf 'synth: %-11s cells %7s  registers %6s  area %9s um2  ' "$top" "$cells" "$registers" "$area"
if [ -n "$spare" ]; then
  printf 'slack %5s ps (estimate)  %s ps (ideal clock, before repair)\n' "$spare" "$ideal"
  echo "synth: $top worst path $path"
  echo "synth: $top voted copy bits $copies, kept in $copy_cells flops, $copies_lost lost"
  [ "$copies" -gt 0 ] && [ "$copies_lost" -eq 0 ] && [ "$copy_cells" -eq "$copies" ] && exit 0
  echo "synth: $top FAILED, voted copies were merged or removed, or none was recorded"
  exit 1
fi

# Anything but a met clock fails
echo "timing MISSED"
echo "$result"
echo "synth: $top worst path $path"
exit 1
