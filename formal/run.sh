#!/usr/bin/env bash
# Runs formal proofs and prints PASS or FAIL per proof.
#   run.sh OUTDIR            every task of every formal/*.sby, in parallel
#   run.sh OUTDIR NAME...    the named proofs only (NAME is FILE-TASK)
#   run.sh --list            the names of every proof
set -u

here=$(cd "$(dirname "$0")" && pwd)

# Proofs are named after the .sby file and its task
proofs=()
for sby in "$here"/*.sby; do
  base=$(basename "$sby" .sby)
  for task in $(awk '/^\[tasks\]/ {t = 1; next} /^\[/ {t = 0} t && NF {print $1}' "$sby"); do
    proofs+=("$base-$task")
  done
done

if [ "${1:-}" = --list ]; then
  printf '%s\n' "${proofs[@]}"
  exit 0
fi
if [ $# -lt 1 ]; then
  echo "usage: $0 OUTDIR [NAME...] or $0 --list" >&2
  exit 2
fi
mkdir -p "$1"
outdir=$(cd "$1" && pwd)
shift
[ $# -gt 0 ] && proofs=("$@")
jobs=${JOBS:-$(nproc)}
# A proof that runs past this many seconds counts as failed. The ring proof of ring B takes
# about 290 s when the machine is loaded as in make ci, so the limit leaves room for that.
limit=${FORMAL_TIME_LIMIT:-900}

# A proof passes only on the tool's own pass line. A fail, an undecided proof, the time
# limit or a tool error all leave it out, and a name without a task fails too.
run_one() {
  local name=$1 base task
  base=${name%%-*}
  task=${name#*-}
  rm -rf "$outdir/$name" "$outdir/$name.result"
  if [ -f "$here/$base.sby" ] &&
    (cd "$here" && timeout "$limit" sby -f -d "$outdir/$name" "$base.sby" "$task") \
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
for name in "${proofs[@]}"; do
  if [ -f "$outdir/$name.result" ]; then
    cat "$outdir/$name.result"
  else
    echo "FAIL formal-$name"
  fi
  grep -q "^PASS" "$outdir/$name.result" 2>/dev/null || status=1
done
exit $status
