#!/usr/bin/env bash
# Formal proof runner
#
# Usage: run.sh BUILD_DIR PROOF...
# Each PROOF is a .sby file in this folder with a prove and a cover task.
# Every mutant of mutants.txt whose proof is named is run on a copy of the
# RTL and must make the proof fail, with a counterexample (FAIL) or with an
# induction step that does not hold (UNKNOWN). Any other result fails the run.
set -uo pipefail
export TMPDIR=/tmp
export TERM=${TERM:-xterm}
[ "$TERM" = dumb ] && export TERM=xterm

build=$(realpath -m "$1")
shift
cd "$(dirname "$0")"
out=$build/formal
mkdir -p "$out"
summary=$out/summary.txt
: > "$summary"
rc=0

# Check the tools
for tool in sby yosys yosys-smtbmc yices-smt2 bitwuzla; do
  command -v "$tool" > /dev/null || { echo "formal: $tool not found"; exit 1; }
done

# Run one sby task and print its status, wall and CPU seconds. A task that
# runs past FORMAL_TIMEOUT seconds is stopped and counts as failed.
limit=${FORMAL_TIMEOUT:-1800}
run_task() {
  local dir=$1 sby=$2 task=$3 log=$4 t0 t1 cpu status
  t0=$(date +%s.%N)
  /usr/bin/time -f '%U %S' -o "$log.time" timeout "$limit" sby -f -d "$dir" "$sby" "$task" > "$log" 2>&1
  t1=$(date +%s.%N)
  cpu=$(tail -1 "$log.time" | awk '{printf "%.1f", $1 + $2}')
  status=$(awk '{print $1}' "$dir/status" 2> /dev/null)
  grep -q 'Command exited with non-zero status 124' "$log.time" && status=TIMEOUT
  echo "${status:-ERROR} $(awk -v a="$t0" -v b="$t1" 'BEGIN {printf "%.1f", b - a}') $cpu"
}

printf '%-24s %-8s %-8s %8s %8s\n' proof task result wall_s cpu_s | tee -a "$summary"
for proof in "$@"; do
  test -f "$proof.sby" || { echo "formal: $proof.sby not found"; rc=1; continue; }

  # Prove, then reach every cover statement
  for task in prove cover; do
    read -r status wall cpu < <(run_task "$out/${proof}_$task" "$proof.sby" "$task" "$out/${proof}_$task.log")
    printf '%-24s %-8s %-8s %8s %8s\n' "$proof" "$task" "$status" "$wall" "$cpu" | tee -a "$summary"
    if [ "$status" != PASS ]; then
      rc=1
      grep -E 'Assert failed|Unreached cover|failed assertion|ERROR|summary' "$out/${proof}_$task.log" | head -20
    fi
  done

  # Run the mutants of this proof on copies, each must fail
  while IFS='|' read -r name mproof file expr; do
    name=$(echo "$name" | xargs)
    mproof=$(echo "$mproof" | xargs)
    file=$(echo "$file" | xargs)
    [ "$mproof" = "$proof" ] || continue
    copy=$out/mutants/$name
    rm -rf "$copy"
    mkdir -p "$copy/dv"
    cp -r ../../rtl "$copy/rtl"
    cp -r . "$copy/dv/formal"
    sed -i "$expr" "$copy/$file"
    if cmp -s "../../$file" "$copy/$file"; then
      printf '%-24s %-8s %-8s\n' "$proof" "$name" "NOEDIT" | tee -a "$summary"
      rc=1
      continue
    fi
    read -r status wall cpu < <(cd "$copy/dv/formal" && run_task "$copy/run" "$proof.sby" prove "$copy/run.log")
    # A failed induction without a base-case trace also stops the proof
    case $status in
      FAIL) result=killed ;;
      UNKNOWN) result=killed-induction ;;
      *) result="survived($status)"; rc=1 ;;
    esac
    caught=$(grep -o 'Assert failed in [^ ]*: [a-z_.]*' "$copy/run.log" | head -1 | awk '{print $NF}')
    printf '%-24s %-8s %-8s %8s %8s %s\n' "$proof" "$name" "$result" "$wall" "$cpu" "$caught" | tee -a "$summary"
  done < <(grep -v '^#' mutants.txt | grep -v '^\s*$')
done

[ "$rc" -eq 0 ] && echo "formal: all passed" || echo "formal: FAILED"
exit "$rc"
