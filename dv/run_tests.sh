#!/usr/bin/env bash
# Run every unit and top-level CI test, in parallel
set -u
cd "$(dirname "$0")/.."
jobs=${TEST_JOBS:-$(nproc)}
mkdir -p build
known=$(grep -v '^#' dv/tests/known_fail.txt 2>/dev/null | awk '{print $1}')

# Collect the targets, units with the plusargs of their CI subset
targets=()
for tb in dv/unit/tb_*.sv; do
  name=$(basename "$tb" .sv); name=${name#tb_}
  args=$(grep -v '^#' dv/tests/unit_subsets.txt 2>/dev/null | awk -v n="$name" '$1 == n' | cut -d' ' -f2-)
  targets+=("unit-$name${args:+ $args}")
done
while read -r name _; do
  [ -n "$name" ] && targets+=("top-$name")
done < <(grep -v '^#' dv/tests/ci_tests.txt 2>/dev/null)
echo "test: ${#targets[@]} targets, $jobs at a time"

# Start the top-level builds first, in the same pool as the tests. Each test
# waits for its build under a lock, and the other cores run unit tests.
configs=$(grep -v '^#' dv/tests/ci_tests.txt 2>/dev/null | awk '{print $2}' | sort -u)
targets=($(printf 'top-config-%s\n' $configs) "${targets[@]}")

# Run each target, keeping its log, and report it as it ends
export BUILD_JOBS=1
: > build/test_results.txt
printf '%s\n' "${targets[@]}" | xargs -P "$jobs" -I{} bash -c \
  'read -r target args <<< "$1"
   if bash scripts/timed.sh "test: $1 ended in" --log "build/$target.out" \
        make -s "$target" UNIT_ARGS="$args" > "build/$target.time"; then
     verdict=PASS; word=passed; else verdict=FAIL; word=failed; fi
   case $target in
     top-config-*) grep "built in" "build/$target.out" || echo "test: build of $target failed" ;;
     *) echo "$verdict $target" >> build/test_results.txt
        echo "$(cat "build/$target.time"), $word" ;;
   esac' _ {}

pass=0; fail=0; kfail=0
while read -r verdict target; do
  name=${target#*-}
  if [ "$verdict" = PASS ]; then
    pass=$((pass + 1))
    if echo "$known" | grep -qx "$name"; then echo "test: $target is listed as a known failure but passed"; fi
  elif echo "$known" | grep -qx "$name"; then
    kfail=$((kfail + 1)); echo "test: $target failed (known issue, see dv/tests/known_fail.txt)"
    tail -5 "build/$target.out" | sed 's/^/  | /'
  else
    fail=$((fail + 1)); echo "test: $target FAILED"
    tail -20 "build/$target.out" | sed 's/^/  | /'
  fi
done < <(sort -k2 build/test_results.txt)
echo "test: $kfail known failures"
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ] && [ $((pass + kfail)) -gt 0 ]
