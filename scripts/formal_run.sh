#!/usr/bin/env bash
# Run one formal proof or cover
set -u

run=$1
proof=${run%%:*}
task=${run##*:}
dir=build/formal/$proof/$task

# Print each run as one block, so that parallel runs do not interleave
start=$(date +%s)
if sby -f -d "$dir" "formal/$proof.sby" "$task" > /dev/null 2>&1; then
  status=0
else
  status=1
fi
seconds=$(( $(date +%s) - start ))

{
  echo "formal: $proof $task, ${seconds} s"
  if [ -f "$dir/logfile.txt" ]; then
    grep -hE "summary: .*(returned|successful|reached cover|failed assertion|unreached)" "$dir/logfile.txt" |
      sed -E 's/^SBY +[0-9:]+ \[[^]]*\] summary: /  /'
  else
    echo "  no log written"
  fi
  if [ "$status" -ne 0 ]; then
    echo "  FAILED, see $dir/logfile.txt"
  fi
} | cat
exit "$status"
