#!/usr/bin/env bash
# usage: dv/run_top.sh <corner> [test[:seed] ...]
set -u

corner=${1:-}
if [ -z "$corner" ]; then
  echo "usage: $0 <h_small|h_default|h_large|h_m8|h_b8m8|h_b8p8m8|d_small|d_default|d_large> [test[:seed] ...]" >&2
  exit 2
fi
shift

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
source scripts/corners.sh

directed="dir_port_order dir_snoop_before_grant dir_snoop_victim dir_same_line_two_ports
dir_atomic_contention dir_hot_bank dir_poison_reload dir_reset_midtraffic dir_snoop_burst
dir_snoop_flood dir_ecc_inject dir_dirty_victim_dbe dir_store_replay_order dir_store_reject_order
dir_rmw_evict dir_scrub_evict dir_stale_grant_pending dir_tag_dbe_dirty"
directed="$directed dir_grant_pending_retry dir_snoop_dirty_burst dir_parked_snoop_wait_list
dir_read_pass dir_reset_first_access dir_axi_errors dir_atomics dir_axi_bursts dir_apb_regs rnd_reset
dir_link_credits dir_full_bank_fairness"
directed="$directed dir_write_merge dir_error_log dir_retry dir_upgrade_invalidated"
directed="$directed dir_hints dir_stride_engine dir_walker_bounds dir_prefetch_store_snoop"

# every corner runs the directed tests on seed 1 and the random suite on several seeds; runs
# take seconds against minutes of compile, so seeds are cheap
seeds() {
  local test=$1
  local count=$2
  local seed
  for seed in $(seq 1 "$count"); do
    echo "$test:$seed"
  done
}
all_directed=$(for t in $directed; do echo "$t:1"; done)
maint_one="dir_maint_range:1 dir_maint_setway:1 rnd_maint:1 rnd_flush_atomics:1 rnd_ecc:1"
maint="$maint_one rnd_maint:2 rnd_flush_atomics:2"
dbuild="dir_host_bias_grant dir_flip_device_recall dir_flip_host_misses dir_flip_parking
dir_victim_hostwr dir_devmem_errors dr03 dr04 dr06 dr12 perf_flip_bound"
all_dbuild=$(for t in $dbuild; do echo "$t:1"; done)
dmaint="dir_maint_devmem:1 dir_walker_host_bias:1 dir_dev_window_end:1 dir_bias_base:1"
mutant_kills="dir_snoop_poison:1 dir_tag_syndrome:1 dir_atomic_decerr_stall:1 dir_upgrade_no_mshr:1
dir_fill_store_stream:1 dir_store_stream_reuse:1 dir_snoop_answer_hold:1"
cover="dir_upgrade_shared:1 dir_clean_victim_dbe:1 dir_walker_poison:1 dir_reset_link_reset:1"

case "$corner" in
  h_small)
    # one port leaves no other port for the fairness case to compete with
    tests="$(seeds smoke 3) $(seeds rnd_coherence 6) $(seeds rnd_stress 2) $(echo "$all_directed" |
      grep -v dir_full_bank_fairness) $maint $mutant_kills"
    tests="$tests $(seeds rnd_coherence_pf 2) perf_prefetch:1 $cover"
    ;;
  h_default)
    tests="$(seeds smoke 3) $(seeds rnd_coherence 8) $(seeds rnd_stress 2) $all_directed perf_hit_rate:1
      perf_stream_miss:1 $maint"
    tests="$tests $(seeds rnd_coherence_pf 2) $(seeds perf_prefetch 3) $cover"
    ;;
  h_large)
    # one seed of each maintenance suite; they run longest here
    tests="$(seeds smoke 3) $(seeds rnd_coherence 4) $(seeds rnd_stress 1) $all_directed $maint_one"
    tests="$tests perf_prefetch:1"
    ;;
  h_m8)
    tests="$(seeds smoke 3) $(seeds rnd_coherence 3) $all_directed perf_stream_m8:1 $maint_one"
    tests="$tests $(seeds rnd_coherence_pf 2) dir_prefetch_yield:1"
    ;;
  h_b8m8 | h_b8p8m8)
    # with one mshr a bank, every new miss of the bank clears the home's GrantPending, so no
    # stale GrantPending snoop can be set up
    tests="$(seeds smoke 3) $(seeds rnd_coherence 3) $(echo "$all_directed" |
      grep -v dir_stale_grant_pending) perf_stream_${corner#h_}:1 $maint_one"
    ;;
  d_small | d_default | d_large)
    # the h random suite mixes device memory lines of both biases into its pool here;
    # perf_hit_rate, perf_stream_* and perf_prefetch carry the h build's targets, so they run
    # at the h corners only
    tests="$(seeds smoke 2) $(seeds rnd_coherence 2) $(seeds rnd_stress 2) $(seeds rnd_coherence_pf 2)
$(seeds rnd_dmix 3) $(seeds rnd_bias 3) $all_dbuild $dmaint $maint_one"
    if [ "$corner" = d_small ]; then
      # one port leaves no other port for the fairness case to compete with; the acceptance
      # test gets more seeds where runs are short
      tests="$tests $(echo "$all_directed" | grep -v dir_full_bank_fairness)"
      tests="$tests rnd_bias:4 rnd_bias:5 rnd_bias:6 rnd_bias:7 rnd_bias:8"
    else
      tests="$tests $all_directed"
    fi
    ;;
  *)
    echo "unknown corner $corner" >&2
    exit 2
    ;;
esac
if [ $# -gt 0 ]; then
  tests="$*"
fi
read -r -a params <<< "$(sea_corner_params "$corner")"

filelist=rtl/sea_h.f
if [ ! -f "$filelist" ]; then
  echo "top-$corner: $filelist missing, nothing can run"
  echo "top-$corner: 0 passed, 1 failed"
  exit 1
fi

# bound checkers stay on in every test
checkers=()
if [ -f rtl/sea_check.f ] && ! grep -q "sea_check.f" "$filelist"; then
  checkers=(-f rtl/sea_check.f)
fi

# SEA_COVERAGE=1 builds with line, branch and cover-property counters in a build folder of its own,
# and each run leaves its data file in coverage/ there for make coverage
coverage=()
build_root=build/dv_top
if [ -n "${SEA_COVERAGE:-}" ]; then
  coverage=(--coverage-line --coverage-user dv/coverage/sea_coverage.vlt)
  build_root=build/dv_top_cov
fi
build=${TOP_BUILD_ROOT:-$build_root}/$corner
mkdir -p "$build/coverage"
# the largest corner builds last in a parallel make test, when the other corners have freed cores
default_jobs=2
[ "$corner" = h_large ] && default_jobs=4
[ "$corner" = h_b8p8m8 ] && default_jobs=3
jobs=${TOP_JOBS:-$default_jobs}
# 2 starts every variable of the design at a random value, as the verification plan asks
rand_reset=${TOP_RAND_RESET:-2}
limit=${TOP_TIMEOUT:-300}
opt=${TOP_OPT:--O1}

# known failures: "<test or test:seed> <corner or *> <reason>"
known_reason() {
  awk -v e="$1" -v c="$corner" 'BEGIN { t = e; sub(/:.*/, "", t) }
    ($1 == t || $1 == e) && ($2 == c || $2 == "*") {
    $1 = ""; $2 = ""; sub(/^ +/, ""); print; exit }' dv/tests/known_failures.txt 2>/dev/null
}

# build once
build_failed=0
echo "top-$corner: building"
if [ -n "${TOP_NO_BUILD:-}" ] && [ -x "$build/obj/Vsea_tb_top" ]; then
  :
elif ! verilator --binary --timing --assert -Wno-fatal \
    --x-assign unique --x-initial unique \
    --timescale 1ns/1ps --top-module sea_tb_top --build-jobs 2 \
    -MAKEFLAGS "OPT_FAST=$opt OPT_SLOW=-O0" \
    "${params[@]}" "${coverage[@]}" \
    +incdir+dv/tb +incdir+dv/tb/host +incdir+dv/tb/devmem +incdir+dv/tests \
    -f "$filelist" "${checkers[@]}" \
    dv/tb/sea_tb_report_pkg.sv dv/tb/sea_link_tb_if.sv dv/tb/host/sea_host_tb_pkg.sv \
    dv/tb/devmem/sea_devmem_tb_if.sv dv/tb/devmem/sea_devmem_tb_pkg.sv \
    dv/tb/sea_axi_tb_if.sv dv/tb/sea_apb_tb_if.sv dv/tb/sea_ctrl_tb_if.sv \
    dv/tb/sea_tb_pkg.sv dv/tests/sea_tests_pkg.sv dv/tb/sea_tb_top.sv \
    -Mdir "$build/obj" > "$build/build.log" 2>&1; then
  grep -E "%Error" "$build/build.log" | head -20
  echo "top-$corner: build failed, see $build/build.log"
  build_failed=1
else
  # data of an older binary would count lines that may have changed since
  rm -f "$build"/coverage/*.dat
fi
if [ "$build_failed" -ne 0 ]; then
  failed=0
  for entry in $tests; do
    reason=$(known_reason "$entry")
    if [ -n "$reason" ]; then
      echo "KNOWN FAIL $entry: $reason"
    else
      echo "FAIL $entry (no build)"
      failed=$((failed + 1))
    fi
  done
  echo "top-$corner: 0 passed, $failed failed"
  [ "$failed" -eq 0 ]
  exit
fi
warnings=$(grep -c "^%Warning" "$build/build.log" || true)
echo "top-$corner: built with $warnings warnings (see $build/build.log)"

run_one() {
  local entry=$1
  local test=${entry%%:*}
  local seed=${entry#*:}
  [ "$seed" = "$entry" ] && seed=1
  local log=$build/$test.$seed.log
  local started=$SECONDS
  rm -f "$build/coverage/$test.$seed.dat"
  timeout "$limit" "$build/obj/Vsea_tb_top" +TEST="$test" +SEED="$seed" \
    +verilator+seed+"$seed" +verilator+rand+reset+"$rand_reset" \
    +verilator+coverage+file+"$build/coverage/$test.$seed.dat" > "$log" 2>&1
  local code=$?
  local verdict
  if [ $code -eq 124 ]; then
    verdict="FAIL (timeout after ${limit}s)"
  elif grep -q "^TEST PASSED: $test\$" "$log" && [ $code -eq 0 ]; then
    verdict=PASS
  elif grep -q "^TEST FAILED" "$log"; then
    verdict="FAIL ($(grep -m1 -E '^(ERROR|%Error)' "$log" | cut -c1-160))"
  else
    verdict="FAIL (crash, exit $code: $(tail -n 2 "$log" | tr '\n' ' ' | cut -c1-160))"
  fi
  echo "$test:$seed $verdict"
  grep "^figure:" "$log" | sed "s/^/  /"
  echo "  time: $test:$seed $((SECONDS - started)) s"
}
export -f run_one
export build limit rand_reset

results=$(for t in $tests; do echo "$t"; done | xargs -P "$jobs" -I{} bash -c 'run_one {}')

passed=0
failed=0
while IFS= read -r line; do
  [ -z "$line" ] && continue
  case "$line" in
    "  figure:"* | "  time:"*)
      echo "$line"
      continue
      ;;
  esac
  name=${line%% *}
  verdict=${line#* }
  reason=$(known_reason "$name")
  if [ "$verdict" = PASS ]; then
    passed=$((passed + 1))
    if [ -n "$reason" ]; then
      echo "PASS $name (listed as a known failure: $reason)"
    else
      echo "PASS $name"
    fi
  elif [ -n "$reason" ]; then
    echo "KNOWN FAIL $name: $reason"
    echo "  ${verdict#FAIL }"
  else
    failed=$((failed + 1))
    echo "FAIL $name ${verdict#FAIL }"
  fi
done <<< "$results"

echo "top-$corner: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
