#!/usr/bin/env bash
# usage: dv/run_top.sh <corner> [--list | test[:seed] ...]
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
directed="$directed dir_write_merge dir_error_log dir_err_burst dir_retry dir_upgrade_invalidated"
directed="$directed dir_hints dir_stride_engine dir_walker_bounds dir_prefetch_store_snoop"

# make test runs each corner's own list on fixed seeds; make regress (TOP_LIST=regress) adds the
# further seeds and entries of the corner
seeds() {
  local test=$1
  local first=$2
  local last=$3
  local seed
  for seed in $(seq "$first" "$last"); do
    echo "$test:$seed"
  done
}
all_directed=$(for t in $directed; do echo "$t:1"; done)
# entries of the first list that the second does not hold
without() {
  local entry
  for entry in $1; do
    case " $(echo $2) " in
      *" $entry "*) ;;
      *) echo "$entry" ;;
    esac
  done
}
maint_one="dir_maint_range:1 dir_maint_setway:1 dir_maint_inv_dirty:1 rnd_maint:1 rnd_flush_atomics:1
  rnd_ecc:1"
dbuild="dir_host_bias_grant dir_flip_device_recall dir_flip_host_misses dir_flip_parking
dir_victim_hostwr dir_devmem_errors dr03 dr04 dr06 dr12 perf_flip_bound"
# the two counterexamples of the message model that need a held BiasGrantAck or a slow HostWr
msg_cex="dir_bias_ack_overtake:1 dir_hostwr_victim_order:1"
all_dbuild=$(for t in $dbuild; do echo "$t:1"; done)
holes="dir_bias_error_page:1 dir_flip_table_error:1 dir_host_data_stray:1
dir_flip_held_upgrade:1 dir_reset_devmem:1 dir_flip_errors:1"
dmaint="dir_maint_devmem:1 dir_maint_flip:1 dir_walker_host_bias:1 dir_dev_window_end:1 dir_bias_base:1
dir_dev_window_host:1 dir_maint_flips:1"
mutant_kills="dir_snoop_poison:1 dir_tag_syndrome:1 dir_atomic_decerr_stall:1 dir_upgrade_no_mshr:1
dir_fill_store_stream:1 dir_store_stream_reuse:1 dir_snoop_answer_hold:1"
# one port leaves no other port for the fairness case to compete with
one_port_directed=$(echo "$all_directed" | grep -v dir_full_bank_fairness)
cover="dir_upgrade_shared:1 dir_clean_victim_dbe:1 dir_walker_poison:1 dir_reset_link_reset:1
dir_snoop_install_cancel:1 dir_snoop_victim_reuse:1"
# stray link messages of a faulty home, the error log's overflow and the cover points that the
# other lists miss; the d corners add their device memory cases
stray="dir_home_stray:1 dir_err_overflow:1 dir_snoop_entry_stale:1"
case "$corner" in
  d_*)
    stray="$stray dir_flip_same_page:1 dir_flip_same_bias:1 dir_walker_devmem_probe:1
      dir_snoop_device_victim:1 dir_reset_devmem_host:1 dir_maint_flip_bound:1"
    ;;
  h_default) stray="$stray perf_hit_rate_stores:1" ;;
esac

# line request, counter, injection and tag error cases of either build; the wrap case needs a
# second port and the other-bank injection a second bank to reach their races
closure="dir_wrap_line_once:1 dir_upgrade_count:1 dir_prefetch_e_store:1 dir_inject_rewrite:1
dir_tag_ce_pair:1 dir_tag_ce_fill:1 dir_store_stream_one_bank:1 dir_tag_ce_all_ways:1"
closure_default="dir_wrap_line_once:1 dir_inject_rewrite_bank:1 dir_store_stream_one_bank:1
dir_tag_ce_all_ways:1"
# WRAP bursts that come back to their first line, behind bursts that fill the port's read slots
# or store slots, and against a burst outside the map; the map cases need the default four ports
wrap_slots="dir_wrap_slots_full:1 dir_wrap_write_slots_full:1"
wrap_default="$wrap_slots dir_wrap_return_map:1 dir_wrap_write_return_map:1"
# flips of failed pages and of pages already in device bias, a held upgrade under a flush, snoops
# of filling device-bias lines, and a maintenance range against a flip
dclosure="dir_flip_failed_home:1 dir_flip_waiter_same_bias:1 dir_flip_held_upgrade_sweep:1
dir_flip_held_hit:1 dir_flip_failed_miss:1 dir_flip_same_bias_wait:1 dir_snoop_device_fill:1
dir_ops_closure:1"
# flip operations on the wait list of a draining entry, and the host flip context's wait bound
flip_waits="dir_flip_drain_victim:1 dir_flip_drain_upgrade:1 dir_host_flip_wait:1"

# a run of the largest corners takes minutes, so make test runs there the random suites and the
# directed tests whose checks depend on the number of banks, ports or mshrs, and make regress the
# rest of their lists
large_directed="dir_snoop_dirty_burst:1 dir_full_bank_fairness:1 dir_hot_bank:1 dir_snoop_flood:1"
# h_small runs every directed test in make test, so h_default keeps those whose checks or figures
# depend on its four ports, four banks or 96 mshrs, and make regress runs the others there
default_directed="dir_port_order:1 dir_same_line_two_ports:1 dir_atomic_contention:1 dir_hot_bank:1
dir_reset_midtraffic:1 dir_snoop_burst:1 dir_snoop_flood:1 dir_store_reject_order:1
dir_grant_pending_retry:1 dir_snoop_dirty_burst:1 dir_parked_snoop_wait_list:1
dir_reset_first_access:1 dir_axi_bursts:1 rnd_reset:1 dir_link_credits:1 dir_full_bank_fairness:1
dir_stride_engine:1 dir_home_stray:1"
d_large_tests="smoke:1 rnd_coherence:1 rnd_stress:1 rnd_bias:1 perf_flip_bound:1
  dir_snoop_dirty_burst:1 dir_flip_errors:1 rnd_reset_dev:1"

# the acceptance suites (rnd_coherence, rnd_flush_atomics, rnd_bias) keep two seeds in make test
# below the largest corners
case "$corner" in
  h_small)
    tests="smoke:1 $(seeds rnd_coherence 1 2) rnd_stress:1 $one_port_directed $maint_one
      rnd_flush_atomics:2 $mutant_kills rnd_coherence_pf:1 perf_prefetch:1 dir_pf_counts:1
      perf_stream_m8:1 $cover
      $stray $closure $wrap_slots rnd_wrap:1"
    more="$(seeds smoke 2 3) $(seeds rnd_coherence 3 6) rnd_stress:2 rnd_maint:2 rnd_coherence_pf:2
      $(seeds rnd_wrap 2 3)"
    ;;
  h_default)
    tests="smoke:1 $(seeds rnd_coherence 1 2) rnd_stress:1 $default_directed perf_hit_rate:1
      perf_stream_miss:1 $maint_one rnd_flush_atomics:2 rnd_coherence_pf:1 perf_prefetch:1
      perf_hit_rate_stores:1 $closure_default"
    more="$(seeds smoke 2 3) $(seeds rnd_coherence 3 8) rnd_stress:2 rnd_maint:2 rnd_coherence_pf:2
      $(seeds perf_prefetch 2 3) $(without "$all_directed $cover $stray $closure" "$tests")"
    ;;
  h_large)
    tests="smoke:1 rnd_coherence:1 rnd_stress:1 $large_directed"
    more="$(seeds smoke 2 3) $(seeds rnd_coherence 2 4) $(without "$all_directed" "$large_directed")
      $maint_one perf_prefetch:1"
    ;;
  h_m8)
    # make regress only, as is h_b8m8: h_b8p8m8 measures the 8-mshr stream in make test
    tests="perf_stream_m8:1 dir_prefetch_yield:1 rnd_coherence:1"
    more="$(seeds smoke 1 3) $(seeds rnd_coherence 2 3) $all_directed $maint_one
      $(seeds rnd_coherence_pf 1 2)"
    ;;
  h_b8m8 | h_b8p8m8)
    # with one mshr a bank, every new miss of the bank clears the home's GrantPending, so no
    # stale GrantPending snoop can be set up
    tests="perf_stream_${corner#h_}:1 rnd_coherence:1"
    more="$(seeds smoke 1 3) $(seeds rnd_coherence 2 3) $(echo "$all_directed" |
      grep -v dir_stale_grant_pending) $maint_one"
    ;;
  d_small | d_default | d_large)
    # the h random suite mixes device memory lines of both biases into its pool here;
    # perf_hit_rate, perf_stream_* and perf_prefetch carry the h build's targets, so they run
    # at the h corners only
    tests="smoke:1 $(seeds rnd_coherence 1 2) rnd_stress:1 rnd_coherence_pf:1 rnd_dmix:1
      $(seeds rnd_bias 1 2) $all_dbuild $msg_cex $dmaint $holes $maint_one $stray $dclosure dir_stage:1
      rnd_reset_dev:1 $flip_waits"
    more="smoke:2 rnd_stress:2 rnd_coherence_pf:2 $(seeds rnd_dmix 2 3) rnd_bias:3"
    case "$corner" in
      d_small)
        # the acceptance test gets more seeds where runs are short; rnd_maint takes device memory
        # lines and flips here
        tests="$tests $one_port_directed rnd_maint:2 rnd_maint:3 rnd_wrap:1"
        more="$more $(seeds rnd_bias 4 8) $(seeds rnd_reset_dev 2 7) rnd_reset_dev:9
          rnd_reset_dev:12 rnd_reset_dev:13 $(seeds rnd_reset_dev 15 18) rnd_reset_dev:20
          $(seeds rnd_wrap 2 3)"
        ;;
      d_default)
        # h_default runs these at the same size and d_small in the same build
        tests="$tests dir_store_stream_one_bank:1 dir_tag_ce_all_ways:1 $wrap_default rnd_wrap:1"
        more="$more $all_directed rnd_reset_dev:2 rnd_reset_dev:6 rnd_reset_dev:9 rnd_stress:6
          rnd_stress:13 rnd_stress:16 rnd_stress:19 rnd_maint:5 $(seeds rnd_wrap 2 3)"
        ;;
      d_large)
        more="$more $(without "$tests $all_directed" "$d_large_tests")"
        tests=$d_large_tests
        ;;
    esac
    ;;
  *)
    echo "unknown corner $corner" >&2
    exit 2
    ;;
esac
case "${TOP_LIST:-ci}" in
  ci) ;;
  regress) tests="$tests $more" ;;
  *)
    echo "unknown list ${TOP_LIST}: ci or regress" >&2
    exit 2
    ;;
esac
if [ "${1:-}" = --list ]; then
  printf '%s\n' $tests
  exit 0
fi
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

source scripts/build_env.sh
build=${TOP_BUILD_ROOT:-build/dv_top}/$corner
# make coverage reads the smallest corners only; a build without the counters compiles and runs
# faster, so the other corners go without them unless TOP_COVERAGE=1 asks
case "$corner" in
  *_small) counters=${TOP_COVERAGE:-1} ;;
  *) counters=${TOP_COVERAGE:-0} ;;
esac
[ "$counters" = 0 ] && coverage=()
mkdir -p "$build/coverage"
# runs of one binary at once; make test sets this and the compile jobs from its share of the cores
jobs=${TOP_JOBS:-2}
# a compile job of a default or large corner takes up to 3 GB, one of a small corner 1.5 GB; the
# model is split into one group a job, so a job of more than two takes less
memory=$((build_jobs * 3))
[ "$build_jobs" -gt 2 ] && memory=$((build_jobs * 2))
case "$corner" in
  *_small) memory=$(((build_jobs * 3 + 1) / 2)) ;;
esac
# 2 starts every variable of the design at a random value, as the verification plan asks
rand_reset=${TOP_RAND_RESET:-2}
# wall-clock guard against a hang; a test of a large corner on a loaded machine takes minutes
limit=${TOP_TIMEOUT:-900}
opt=${TOP_OPT:--O1}

# known failures, one a line: test, corners and seeds (each a comma-separated list, or * for
# every one), then an extended regular expression; the comment lines above an entry give its
# reason. A failing run is a known failure when one entry's expression matches its verdict's
# message and every error line of its log, so that any other failure of a listed test fails
known_reason() {
  local entry=$1
  local message=$2
  local log=$build/${entry%%:*}.${entry#*:}.log
  {
    echo "$message"
    grep -E '^(ERROR|%Error)' "$log" 2> /dev/null | cut -c1-400
  } | awk -v test="${entry%%:*}" -v seed="${entry#*:}" -v corner="$corner" '
    function listed(values, value) {
      return values == "*" || index("," values ",", "," value ",") > 0
    }
    FNR == NR {
      messages[++count] = $0
      next
    }
    /^#/ {
      line = $0
      sub(/^# */, "", line)
      reason = reason == "" ? line : reason " " line
      next
    }
    NF >= 4 && $1 == test && listed($2, corner) && listed($3, seed) {
      pattern = $0
      sub(/^[^ ]+ +[^ ]+ +[^ ]+ +/, "", pattern)
      matched = 1
      for (i = 1; i <= count; i++) {
        if (messages[i] !~ pattern) {
          matched = 0
        }
      }
      if (matched) {
        print reason == "" ? "no reason given" : reason
        exit
      }
    }
    { reason = "" }' - dv/tests/known_failures.txt 2> /dev/null
}

# whether a test has a known failure listed, at any corner and seed, or with "here" at this corner
# and the entry's seed
known_listed() {
  local entry=$1
  awk -v test="${entry%%:*}" -v seed="${entry#*:}" -v corner="$corner" -v here="${2:-}" '
    function listed(values, value) {
      return here == "" || values == "*" || index("," values ",", "," value ",") > 0
    }
    !/^#/ && NF >= 4 && $1 == test && listed($2, corner) && listed($3, seed) { found = 1 }
    END { exit !found }' dv/tests/known_failures.txt 2> /dev/null
}

# build once
build_failed=0
build_started=$SECONDS
echo "top-$corner: building"
if [ -n "${TOP_NO_BUILD:-}" ] && [ -x "$build/obj/Vsea_tb_top" ]; then
  :
elif ! scripts/mem_gate.sh "$memory" --cores "$build_jobs" verilator --binary --timing --assert -Wno-fatal \
    --x-assign unique --x-initial unique \
    --timescale 1ns/1ps --top-module sea_tb_top --build-jobs "$build_jobs" \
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
    echo "FAIL $entry (no build)"
    failed=$((failed + 1))
  done
  echo "top-$corner: 0 passed, $failed failed"
  [ "$failed" -eq 0 ]
  exit
fi
warnings=$(grep -c "^%Warning" "$build/build.log" || true)
echo "top-$corner: built in $((SECONDS - build_started)) s with $warnings warnings (see $build/build.log)"

run_one() {
  local entry=$1
  local test=${entry%%:*}
  local seed=${entry#*:}
  [ "$seed" = "$entry" ] && seed=1
  local log=$build/$test.$seed.log
  local started=$SECONDS
  rm -f "$build/coverage/$test.$seed.dat"
  scripts/mem_gate.sh 0 --cores 1 timeout "$limit" "$build/obj/Vsea_tb_top" +TEST="$test" +SEED="$seed" \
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

# the random suites and measurements first, because they run longest
ordered=$(
  printf '%s\n' $tests | grep -E '^(rnd|perf)_'
  printf '%s\n' $tests | grep -vE '^(rnd|perf)_'
)
results=$(echo "$ordered" | xargs -P "$jobs" -I{} bash -c 'run_one {}')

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
  if [ "$verdict" = PASS ]; then
    passed=$((passed + 1))
    if known_listed "$name" here; then
      echo "PASS $name (listed as a known failure here)"
    else
      echo "PASS $name"
    fi
    continue
  fi
  message=${verdict#FAIL (}
  message=${message%)}
  reason=$(known_reason "$name" "$message")
  if [ -n "$reason" ]; then
    echo "KNOWN FAIL $name: $reason"
    echo "  $message"
  else
    failed=$((failed + 1))
    note=""
    known_listed "$name" && note=" (its known failures in dv/tests/known_failures.txt do not match)"
    echo "FAIL $name ${verdict#FAIL }$note"
  fi
done <<< "$results"

echo "top-$corner: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
