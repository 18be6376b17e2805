#!/usr/bin/env bash
# Judge the Yosys structural check
set -u
log=$1
dir=$(dirname "$log")
fail=0
for f in check.txt latches.txt stat.txt; do
  [ -s "$dir/$f" ] || { echo "elab: missing report $f"; exit 1; }
done
if grep -qiE 'multiple conflicting drivers|found logic loop|is used but has no driver|undriven' "$dir/check.txt"; then
  echo "elab: structural problems:"; grep -iE 'conflicting|loop|no driver|undriven' "$dir/check.txt" | head -40; fail=1
fi
if ! grep -qE 'Found and reported 0 problems' "$dir/check.txt"; then
  echo "elab: check reported problems:"; grep -iE 'warning|problem' "$dir/check.txt" | head -40; fail=1
fi
latches=$(grep -oE '^[0-9]+ objects' "$dir/latches.txt" | awk '{print $1}')
[ -n "$latches" ] || { echo "elab: latch count not found"; exit 1; }
if [ "$latches" != "0" ]; then echo "elab: $latches latch cells"; fail=1; fi
cells=$(grep -oE '[0-9]+ cells' "$dir/stat.txt" | tail -1 | awk '{print $1}')
echo "elab: $cells coarse cells after flatten, $latches latches, check: $(grep -oE 'Found and reported [0-9]+ problems' "$dir/check.txt")"
exit $fail
