#!/usr/bin/env bash
# Runs top-cut_hold_random and top-depth_cut_hold_random on more seeds, one
# process per seed and top, and lists the seeds that failed.
# usage: fuzz_cut.sh BUILD JOBS "TOPS" "SEEDS"
set -u
build=$1
jobs=$2
tops=$3
seeds=$4
dir=$build/harness/fuzz
mkdir -p "$dir"

run_one() {
  local build=$1 dir=$2 test=$3 seed=$4 bin
  case $test in
    depth_*) bin=$build/harness/depth/csd_tb ;;
    *) bin=$build/harness/tb/csd_tb ;;
  esac
  local log=$dir/${test}_$seed.log
  mkdir -p "$dir/${test}_$seed"
  if "$bin" +test="$test" +seed=1 +fuzz_seeds="$seed" +run_dir="$dir/${test}_$seed" \
      +verilator+rand+reset+2 +verilator+seed+1 > "$log" 2>&1; then
    echo "pass $test seed $seed"
  else
    echo "FAIL $test seed $seed ($log)"
  fi
}
export -f run_one

for test in $tops; do
  for seed in $seeds; do
    echo "$build $dir $test $seed"
  done
done | xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ | tee "$dir/summary.txt"

if grep -q '^FAIL' "$dir/summary.txt"; then
  echo "$(grep -c '^FAIL' "$dir/summary.txt") of $(wc -l < "$dir/summary.txt") runs failed"
  exit 1
fi
echo "all $(wc -l < "$dir/summary.txt") runs passed"
