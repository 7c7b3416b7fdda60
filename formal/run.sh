#!/usr/bin/env bash
# Runs every task of every formal/*.sby and prints PASS or FAIL per proof
set -u

if [ $# -ne 1 ]; then
  echo "usage: $0 OUTDIR" >&2
  exit 2
fi
here=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$1"
outdir=$(cd "$1" && pwd)
jobs=${JOBS:-$(nproc)}
# A proof that runs past this many seconds counts as failed
limit=${FORMAL_TIME_LIMIT:-300}

# Proofs are named after the .sby file and its task
proofs=()
for sby in "$here"/*.sby; do
  base=$(basename "$sby" .sby)
  for task in $(awk '/^\[tasks\]/ {t = 1; next} /^\[/ {t = 0} t && NF {print $1}' "$sby"); do
    proofs+=("$base:$task")
  done
done

run_one() {
  local base=${1%%:*} task=${1#*:}
  local name=$base-$task
  rm -f "$outdir/$name.result"
  if (cd "$here" && timeout "$limit" sby -f -d "$outdir/$name" "$base.sby" "$task") \
    > "$outdir/$name.log" 2>&1 && grep -aq "DONE (PASS" "$outdir/$name.log"; then
    echo "PASS formal-$name" > "$outdir/$name.result"
  else
    echo "FAIL formal-$name" > "$outdir/$name.result"
  fi
}

if [ ${#proofs[@]} -eq 0 ]; then
  echo "FAIL formal (no proof found)"
  exit 1
fi

# Parallel runs, at most $jobs at a time
running=0
for proof in "${proofs[@]}"; do
  run_one "$proof" &
  running=$((running + 1))
  if [ "$running" -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
done
wait

status=0
for proof in "${proofs[@]}"; do
  name=${proof%%:*}-${proof#*:}
  if [ -f "$outdir/$name.result" ]; then
    cat "$outdir/$name.result"
  else
    echo "FAIL formal-$name"
  fi
  grep -q "^PASS" "$outdir/$name.result" 2>/dev/null || status=1
done
exit $status
