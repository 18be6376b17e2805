#!/usr/bin/env bash
# Formal proof runner
#
# Usage: run.sh BUILD_DIR PROOF...
# Each PROOF is a .sby file in this folder with a prove and a cover task.
# Every mutant of mutants.txt whose proof is named is run on a copy of the
# RTL and must make the proof fail, with a counterexample (FAIL) or with an
# induction step that does not hold (UNKNOWN). Any other result fails the run.
# The tasks run FORMAL_JOBS at a time (every core by default).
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
jobs=${FORMAL_JOBS:-$(nproc)}

# Check the tools
for tool in sby yosys yosys-smtbmc yices-smt2 bitwuzla flock; do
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

# Run a prove or cover task, which must pass
proof_job() {
  local proof=$1 task=$2 status wall cpu
  read -r status wall cpu < <(run_task "$out/${proof}_$task" "$proof.sby" "$task" "$out/${proof}_$task.log")
  printf '%-24s %-8s %-8s %8s %8s\n' "$proof" "$task" "$status" "$wall" "$cpu"
  if [ "$status" != PASS ]; then
    grep -E 'Assert failed|Unreached cover|failed assertion|ERROR|summary' "$out/${proof}_$task.log" \
      | head -20 > "$detail"
    return 1
  fi
}

# Run a planted fault on its own copy, which must make the proof fail
mutant_job() {
  local proof=$1 name=$2 file=$3 expr=$4 copy status wall cpu result caught
  copy=$out/mutants/$name
  rm -rf "$copy"
  mkdir -p "$copy/dv"
  cp -r ../../rtl "$copy/rtl"
  cp -r . "$copy/dv/formal"
  sed -i "$expr" "$copy/$file"
  if cmp -s "../../$file" "$copy/$file"; then
    printf '%-24s %-8s %-8s\n' "$proof" "$name" "NOEDIT"
    return 1
  fi
  read -r status wall cpu < <(cd "$copy/dv/formal" && run_task "$copy/run" "$proof.sby" prove "$copy/run.log")

  # A failed induction without a base-case trace also stops the proof
  case $status in
    FAIL) result=killed ;;
    UNKNOWN) result=killed-induction ;;
    *) result="survived($status)" ;;
  esac
  # Name the assertion of the base-case trace ahead of the induction step's,
  # because the two engines of smtbmc run side by side and either can log first
  caught=$({
    grep 'Assert failed in' "$copy/run.log" | grep -v 'induction: '
    grep 'induction: .*Assert failed in' "$copy/run.log"
  } | head -1 | grep -o 'Assert failed in [^ ]*: [a-z_.]*' | awk '{print $NF}')
  printf '%-24s %-8s %-8s %8s %8s %s\n' "$proof" "$name" "$result" "$wall" "$cpu" "$caught"
  [[ $result == killed* ]]
}

# List the jobs in the order of the summary. The fields are split by the
# unit separator, because the sed expressions of mutants.txt can hold a bar.
sep=$'\037'
job_args=()
for proof in "$@"; do
  test -f "$proof.sby" || { echo "formal: $proof.sby not found"; rc=1; continue; }
  job_args+=("proof_job${sep}$proof${sep}prove" "proof_job${sep}$proof${sep}cover")
  while IFS='|' read -r name mproof file expr; do
    name=$(echo "$name" | xargs)
    mproof=$(echo "$mproof" | xargs)
    file=$(echo "$file" | xargs)
    [ "$mproof" = "$proof" ] && job_args+=("mutant_job${sep}$proof${sep}$name${sep}$file${sep}$expr")
  done < <(grep -v '^#' mutants.txt | grep -v '^\s*$')
done

# Run one job, keeping its line for the summary and printing it as it ends.
# The lock keeps the lines of jobs that end together apart.
lines=$out/lines
rm -rf "$lines"
mkdir -p "$lines"
run_job() {
  local index=$1 fields detail=$lines/$index.detail
  IFS=$sep read -r -a fields <<< "${job_args[$index]}"
  : > "$detail"
  "${fields[@]}" > "$lines/$index.line"
  echo $? > "$lines/$index.rc"
  flock "$lines/print.lock" cat "$lines/$index.line" "$detail"
}

printf '%-24s %-8s %-8s %8s %8s\n' proof task result wall_s cpu_s
echo "formal: ${#job_args[@]} tasks, $jobs at a time"
running=0
for index in "${!job_args[@]}"; do
  if [ "$running" -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
  run_job "$index" &
  running=$((running + 1))
done
wait

# Write the summary in list order, and fail on any job that failed
printf '%-24s %-8s %-8s %8s %8s\n' proof task result wall_s cpu_s >> "$summary"
for index in "${!job_args[@]}"; do
  cat "$lines/$index.line" >> "$summary"
  [ "$(cat "$lines/$index.rc" 2> /dev/null)" = 0 ] || rc=1
done

[ "$rc" -eq 0 ] && echo "formal: all passed" || echo "formal: FAILED"
exit "$rc"
