#!/usr/bin/env bash
# Runs one top-level test: source, model, RTL testbench and the checks
set -u

if [ $# -ne 2 ]; then
  echo "usage: $0 NAME OUTDIR, or $0 --build PARENT to build the testbench of PARENT/*" >&2
  exit 2
fi
name=$1
root=$(cd "$(dirname "$0")/.." && pwd)
jobs=${JOBS:-$(nproc)}

# The Verilator build is shared by every test folder under one parent. Extra Verilator
# options (waveform tracing, for example) get a build folder of their own, and so do the long
# runs (TB_LONG=1). A build happens only when a source is newer than the binary, one at a time.
build_testbench() {
  local build_dir=$1/tb-verilator log=$2 stale=yes
  local -a profile
  # CI builds carry line and branch coverage and the cover points, so the runs of make test
  # also serve make coverage. With TB_LONG=1 a long run takes a build without coverage, at
  # -O3 and on TB_THREADS threads.
  if [ "${TB_LONG:-0}" = 1 ]; then
    build_dir=$build_dir-long-t${TB_THREADS:-1}
    profile=(--threads "${TB_THREADS:-1}" -O3 -MAKEFLAGS "OPT_FAST=-O3 OPT_GLOBAL=-O3")
  else
    profile=(--coverage-line --coverage-user)
  fi
  [ -n "${TB_VERILATOR_FLAGS:-}" ] && build_dir=$build_dir-$(echo "$TB_VERILATOR_FLAGS" | md5sum | cut -c1-8)
  mkdir -p "$build_dir"
  testbench=$build_dir/Vtb_top
  exec 9> "$build_dir.lock"
  flock 9
  if [ -x "$testbench" ] && [ -z "$(find "$root/rtl" "$root/dv/tb" -type f \
    -newer "$testbench" | head -1)" ]; then
    stale=no
  fi
  # Built from the top of the tree with relative names, no output groups and small C++ files,
  # so a mutant copy elsewhere produces the same C++ for every unchanged module, and the
  # compiler cache recompiles only the small file that holds the changed line.
  if [ $stale = yes ] && ! (cd "$root" && verilator --binary --timing --assert -j "$jobs" \
    --output-groups 0 --output-split 4000 --output-split-cfuncs 4000 \
    -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique "${profile[@]}" \
    ${TB_VERILATOR_FLAGS:-} -F dv/tb/tb.f --top-module tb_top \
    -Mdir "$build_dir") > "$log" 2>&1; then
    flock -u 9
    return 1
  fi
  [ $stale = yes ] && touch "$testbench"
  flock -u 9
  return 0
}

if [ "$name" = --build ]; then
  mkdir -p "$2"
  parent=$(cd "$2" && pwd)
  if [ "${TB_LONG:-0}" = 1 ]; then
    build_testbench "$parent" "$parent/tb-build-long-t${TB_THREADS:-1}.log"
  else
    build_testbench "$parent" "$parent/tb-build.log"
  fi
  exit
fi
test_file=$root/dv/tests/$name.test
# A test file outside the suite (the random seeds of make test-random) is given by its path
if [ -f "$name" ]; then
  test_file=$(cd "$(dirname "$name")" && pwd)/$(basename "$name")
fi
cases=$root/dv/tests/cases
mkdir -p "$2"
outdir=$(cd "$2" && pwd)

if [ ! -f "$test_file" ]; then
  echo "no test $test_file" >&2
  exit 2
fi
if ! command -v ffmpeg > /dev/null; then
  echo "source: FAILED (ffmpeg is not installed; apt-get install ffmpeg)"
  exit 1
fi
key() { python3 "$cases/testfile.py" get "$test_file" "$1"; }
sim=$(key sim) || exit 1
# Mutant runs take Verilator alone
[ -n "${TOP_SIM:-}" ] && sim=$TOP_SIM
seed=$(key seed)
# Wall-clock guard behind the testbench's own cycle watchdog, allowing 1,000 cycles a second
max_cycles=$(key max_cycles)
wall_limit=$((max_cycles / 1000 > 3600 ? max_cycles / 1000 : 3600))
wall_limit=${TOP_WALL_LIMIT:-$wall_limit}

# Source
echo "== source"
if ! python3 "$cases/make_source.py" "$test_file" "$outdir/source.yuv"; then
  echo "source: FAILED (the source could not be made)"
  exit 1
fi
rm -f "$outdir/roi.bin"
if ! python3 "$cases/testfile.py" roi-map "$test_file" "$outdir/roi.bin"; then
  echo "source: FAILED (the ROI map could not be made)"
  exit 1
fi

# Model
echo "== model"
model_state="not built"
rm -f "$outdir"/model.* "$outdir"/rtl.* "$outdir"/*decoded.yuv
mkdir -p "$root/build"
if (cd "$root" && flock "$root/build/.model.lock" make -s model) > "$outdir/model-build.log" 2>&1 &&
  [ -x "$root/build/model/alr_model" ]; then
  python3 "$cases/testfile.py" model-config "$test_file" "$outdir/roi.bin" > "$outdir/model.test"
  if timeout "$wall_limit" "$root/build/model/alr_model" "$outdir/model.test" \
    "$outdir/source.yuv" "$outdir/model" > "$outdir/model.log" 2>&1; then
    model_state="ran"
  else
    model_state="exited with an error (model.log)"
  fi
else
  model_state="not built (model-build.log)"
fi
echo "model $model_state"

plusargs=$(python3 "$cases/testfile.py" plusargs "$test_file" source.yuv rtl) || exit 1

# The exit code goes beside the log, because a simulator may print a pass and still fail
finish_run() {
  echo "$1" > "$2/rtl.exit"
  [ "$1" -eq 124 ] && echo "%Error: wall-clock limit of $wall_limit s reached" >> "$2/rtl.log"
  return 0
}

run_verilator() {
  echo "== verilator build"
  if ! build_testbench "$(dirname "$outdir")" "$outdir/tb-build.log"; then
    echo "%Error: the testbench did not build (tb-build.log)" > "$outdir/rtl.log"
    echo 1 > "$outdir/rtl.exit"
    return 1
  fi
  echo "== verilator run"
  # Failed assertions are logged and the run goes on, as in the event simulator,
  # so the outputs show what follows the first failure; the tb check still fails.
  # shellcheck disable=SC2086
  # Line-buffered, so the log of a long run can be read while it runs
  (cd "$outdir" && timeout "$wall_limit" stdbuf -oL "$testbench" $plusargs \
    +verilator+seed+"$seed" +verilator+rand+reset+2 +verilator+error+limit+1000000 \
    > rtl.log 2>&1)
  finish_run $? "$outdir"
}

# The event simulator's command comes from the tool include. TB_FILELIST replaces the
# testbench's file list, for the gate-level run of make gate-top.
run_simulator() {
  local dir=$1 command
  mkdir -p "$dir"
  rm -f "$dir"/rtl.*
  command=$(make -s --no-print-directory -C "$root" -f - sim-command \
    FILELIST="${TB_FILELIST:-$root/dv/tb/tb.f}" SEED="$seed" DIR="$dir" <<'EOF'
include tools/tools.mk
sim-command:
	@echo '$(call sim_run,$(FILELIST),tb_top,$(SEED),$(DIR))'
EOF
  ) || {
    echo "%Error: no simulator command in the tool include" > "$dir/rtl.log"
    echo 1 > "$dir/rtl.exit"
    return 1
  }
  echo "== simulator run"
  if [ "$dir" != "$outdir" ]; then
    ln -sf "$outdir/source.yuv" "$dir/source.yuv"
    [ -f "$outdir/roi.bin" ] && ln -sf "$outdir/roi.bin" "$dir/roi.bin"
  fi
  # shellcheck disable=SC2086
  (cd "$dir" &&
    timeout "$wall_limit" $command $plusargs > rtl.log 2>&1)
  finish_run $? "$dir"
  # The compiled model of a run takes about 550 MB and is never reused, so drop it
  rm -rf "$dir/sim-cache"
}

status=0
case "$sim" in
  verilator)
    run_verilator
    ;;
  simulator)
    run_simulator "$outdir"
    ;;
  both)
    run_verilator
    run_simulator "$outdir/simulator"
    ;;
  *)
    echo "sim: FAILED (unknown value '$sim')"
    exit 1
    ;;
esac

# TOP_CHECK replaces the checks, for the gate-level run, which writes no trace
echo "== checks"
python3 "${TOP_CHECK:-$cases/check.py}" "$outdir" "$test_file" "$model_state" || status=1

# With both simulators, the second must give the same outputs and its own pass
if [ "$sim" = both ]; then
  other=$outdir/simulator
  if grep -q "TEST PASSED" "$other/rtl.log" 2>/dev/null &&
    ! grep -q -E 'ERROR|FATAL|%Error|Assertion failed' "$other/rtl.log" &&
    [ "$(cat "$other/rtl.exit" 2>/dev/null)" = 0 ]; then
    echo "simulator_tb: PASS (TEST PASSED)"
  else
    echo "simulator_tb: FAILED ($(grep -m1 -E 'ERROR|FATAL|Error' "$other/rtl.log" 2>/dev/null ||
      echo 'no verdict in rtl.log'))"
    status=1
  fi
  python3 "$cases/check.py" --same "$outdir" "$other" "$test_file" || status=1
fi

exit $status
