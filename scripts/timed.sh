#!/usr/bin/env bash
# Timed command
# Usage: timed.sh LABEL [--log FILE] COMMAND...
label=$1
shift
log=/dev/null
if [ "${1:-}" = --log ]; then
  log=$2
  shift 2
fi
times_file=$(mktemp)

# Keep the report out of the command's streams
TIMEFORMAT='%3R %3U %3S'
if [ "$log" = /dev/null ]; then
  { time "$@" 2>&3; } 3>&2 2> "$times_file"
else
  { time "$@" > "$log" 2>&1; } 2> "$times_file"
fi
rc=$?

read -r wall user sys < "$times_file"
rm -f "$times_file"
awk -v l="$label" -v w="$wall" -v u="$user" -v s="$sys" \
  'BEGIN { printf "%s %.1f s wall, %.1f s cpu\n", l, w, u + s }'
exit $rc
