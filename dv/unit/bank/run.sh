#!/usr/bin/env bash
# bank unit testbench at the smallest corner, at one bank of the default build and at one bank of
# the build with two mshrs a bank
# usage: dv/unit/bank/run.sh [corner [test[:seed[:sets[:options]]] ...]]
set -u

root=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$root" || exit 1
bench=dv/unit/bank
build=build/vbank
mkdir -p "$build"

source scripts/build_env.sh

# one corner and some of its entries, each run with the seed it has in the whole list
only_corner=${1:-}
[ $# -gt 0 ] && shift
only_entries=("$@")
declare -A matched=()

# a run of some entries keeps the coverage data of the last whole run
mkdir -p "$build/coverage"
[ -z "$only_corner" ] && rm -f "$build"/coverage/*.dat

passed=0
failed=0
known=0

# random entries: test:seed:sets of lines:plusargs joined by +
tests=(sweep dir_basic dir_atomics dir_same_line_misses dir_secondary_miss
  dir_store_after_grant_s dir_eviction dir_snoop_victim dir_snoop_before_grant
  dir_snoop_stale_grant dir_retry dir_ecc_data dir_ecc_tag dir_same_line_replay
  dir_miss_after_snoop dir_upgrade_victim dir_grant_s_store_snoop dir_victim_waiters
  dir_victim_race dir_upgrade_race dir_stale_match dir_replay_after_grant_s dir_replay_ring_order
  dir_parked_snoop_order dir_op_line dir_op_owner dir_op_setway dir_op_clean_snoop
  dir_op_setway_atomic dir_op_poison rnd_op_flood dir_victim_forward_once
  dir_pf_miss_use dir_pf_hit_drop dir_pf_reserve dir_pf_merge_load dir_pf_merge_store dir_probe
  dir_pf_unused dir_pf_late_lost dir_pf_unused_ecc rnd_bank_pf:31 rnd_bank_pf:32:1 rnd_bank_pf:33:2:snoops=20+grant_delay=100
  dir_stray_idle dir_stray_live dir_stray_victim
  rnd_bank:11 rnd_bank:12 rnd_bank:13:1 rnd_bank:14:1 rnd_bank:15:2 rnd_bank:53:3
  rnd_bank:216:1:grant_delay=20+no_retry
  rnd_bank:208:2:snoops=10+link_ready=75+grant_delay=100
  rnd_bank:304:2:snoops=10+link_ready=90+grant_delay=100+latency=0
  rnd_bank:306:1:snoops=30+link_ready=45+grant_delay=20+latency=20
  rnd_bank:405:1:snoops=20+link_ready=30+grant_delay=20+latency=10
  rnd_bank:421:2:snoops=20+link_ready=45+grant_delay=100+latency=10
  rnd_ops:31 rnd_ops:32:1 rnd_ops:33:3:ops=30+snoops=15
  dir_snoop_hit_stream:71 dir_upgrade_wait_share:72 dir_store_miss_reuse:73
  dir_snoop_fill_merge:81 dir_join_fill_install:82 dir_join_victim_ack:83 dir_grant_in_snoop_s2:84
  dir_set_misses_after_reset:85 dir_snoop_then_store:86 dir_wait_last_entry:87
  dir_tag_error_twice:88 dir_retry_in_snoop_s2:89
  dir_stray_unsent:74 dir_stray_retry_beat:75 dir_stray_grant_state:76 dir_store_pair_reuse:77
  dir_snoop_beats_busy:91 dir_tag_errors_two_ways:92 dir_tag_repair_install:93 dir_tag_errors_all_ways:95
  dir_grant_s_count:92 dir_pf_grant_e:93 dir_interleaved_pair_reuse:94)

# cases that only fit the wait buffer of a bank with few mshrs; dir_fill_livelock builds its case
# only with the request timing of some seeds, so it keeps the seed it was written with. the
# rnd_ops seeds are ones on which draining lists once waited on each other for ever
few_mshr_tests=(dir_fill_livelock:47
  rnd_ops:13:1 rnd_ops:63:1 rnd_ops:228:1
  rnd_ops:8:2:ops=30+snoops=15 rnd_ops:567:2:ops=30+snoops=15 rnd_ops:933:2:ops=30+snoops=15
  rnd_ops:1303:2:ops=30+snoops=15 rnd_ops:1772:2:ops=30+snoops=15 rnd_ops:1944:2:ops=30+snoops=15
  rnd_ops:828:3:ops=30+snoops=15)

declare -A corners=(
  [small]="-GBANK_INDEX=0 -GCAPACITY=65536 -GWAYS=4 -GBANKS=1 -GMSHRS=8"
  [default]="-GBANK_INDEX=2 -GCAPACITY=524288 -GWAYS=8 -GBANKS=4 -GMSHRS=96"
  [m8]="-GBANK_INDEX=1 -GCAPACITY=524288 -GWAYS=8 -GBANKS=4 -GMSHRS=8"
)

# the packages and the interfaces of the top file list
mapfile -t sources < <(grep -E "^rtl/(pkg|if)/|^rtl/devmem/sea_devmem_pkg.sv" rtl/sea_h.f)
sources+=(rtl/if/sea_bank_op_if.sv)
mapfile -t pf < <(grep -E "^rtl/(pf/sea_pf_pkg|if/)" rtl/pf.f)
sources+=("${pf[@]}")
mapfile -t common < rtl/common.f
mapfile -t bank < rtl/bank.f
sources+=("${common[@]}" "${bank[@]}")

# checkers named by the bind files that exist
for binds in rtl/check/sea_common_binds.sv rtl/check/sea_bank_binds.sv; do
  [ -f "$binds" ] || continue
  for checker in $(awk '$1 == "bind" {print $3}' "$binds" | sort -u); do
    sources+=("rtl/check/$checker.sv")
  done
  sources+=("$binds")
done
sources+=("$bench/sea_bank_tb_if.sv" "$bench/sea_bank_tb_pkg.sv" "$bench/sea_bank_tb.sv")

# known failures, one a line: test, corners and seeds (each a comma-separated list, or * for
# every one), then an extended regular expression; the comment lines above an entry give its
# reason. A failing run is a known failure when one entry's expression matches its first error
# line and every other error line of its log, so that any other failure of a listed test fails
known_reason() {
  local test=$1
  local seed=$2
  local corner=$3
  local message=$4
  local log=$5
  {
    echo "$message"
    grep -E '^ERROR|%Error' "$log" 2> /dev/null | cut -c1-400
  } | awk -v test="$test" -v seed="$seed" -v corner="$corner" '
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
    { reason = "" }' - "$bench/known_failures.txt" 2> /dev/null
}

# status, corner, entry as listed, its seed, and the first error line and log of a failing run
record() {
  local status=$1
  local corner=$2
  local entry=$3
  local seed=$4
  local message=${5:-}
  local log=${6:-}
  local reason
  if [ "$status" = PASS ]; then
    passed=$((passed + 1))
    echo "PASS $corner $entry"
    return
  fi
  reason=$(known_reason "${entry%%:*}" "$seed" "$corner" "$message" "$log")
  if [ -n "$reason" ]; then
    known=$((known + 1))
    echo "KNOWN $corner $entry: $reason"
  else
    failed=$((failed + 1))
    echo "FAIL $corner $entry"
  fi
}

# one entry of a corner's list on its binary: "PASS" or "FAIL" and the first error line, then the
# log's error lines
run_entry() {
  local corner=$1
  local entry=$2
  local seed=$3
  local test sets options extra log status
  IFS=: read -r test _ sets options <<< "$entry"
  extra=()
  [ -n "$sets" ] && extra=(+sets="$sets")
  for option in ${options//+/ }; do
    extra+=("+$option")
  done
  log=$build/${corner}_${test}_$seed.log
  scripts/mem_gate.sh 0 --cores 1 timeout 1200 "$build/$corner/sea_bank_tb" +test="$test" +seed="$seed" \
    +verilator+seed+"$seed" +verilator+coverage+file+"$build/coverage/${corner}_${test}_$seed.dat" \
    +verilator+rand+reset+2 "${extra[@]}" > "$log" 2>&1
  status=$?
  if [ $status -eq 0 ] && grep -q "^RESULT $test PASS" "$log"; then
    echo "PASS"
  else
    message=$(grep -m1 -E '^ERROR|%Error' "$log" | cut -c1-160)
    [ -z "$message" ] && message="exit $status: $(tail -n 1 "$log" | cut -c1-120)"
    echo "FAIL $message"
    grep -E '^ERROR|%Error|RESULT' "$log" | head -6 | sed 's/^/    /'
  fi
}
export -f run_entry
export build

# the smallest build hits all that the three hit together, so the others run in make regress
run_corners=(small)
[ "${TOP_LIST:-ci}" = regress ] && run_corners+=(default m8)
if [ -n "$only_corner" ]; then
  if [ -z "${corners[$only_corner]:-}" ]; then
    echo "no corner named $only_corner"
    exit 2
  fi
  run_corners=("$only_corner")
fi

for corner in "${run_corners[@]}"; do
  dir=$build/$corner
  # shellcheck disable=SC2086
  if ! scripts/mem_gate.sh 2 --cores "$build_jobs" verilator --binary --timing --assert -j 2 --build-jobs "$build_jobs" -Wno-fatal -Wno-lint -Wno-style \
    "${coverage[@]}" --top-module sea_bank_tb ${corners[$corner]} -I"$bench" --Mdir "$dir" -o sea_bank_tb \
    "${sources[@]}" > "$build/build_$corner.log" 2>&1; then
    failed=$((failed + 1))
    echo "FAIL $corner build"
    grep -E '%Error' "$build/build_$corner.log" | head -10
    continue
  fi
  index=0
  entries=("${tests[@]}")
  [ "$corner" = m8 ] && entries+=("${few_mshr_tests[@]}")
  jobs=()
  for entry in "${entries[@]}"; do
    index=$((index + 1))
    if [ ${#only_entries[@]} -gt 0 ]; then
      wanted=0
      for only in "${only_entries[@]}"; do
        if [ "$only" = "$entry" ] || [ "$only" = "${entry%%:*}" ]; then
          wanted=1
          matched[$only]=1
        fi
      done
      [ $wanted -eq 1 ] || continue
    fi
    IFS=: read -r _ seed _ <<< "$entry"
    [ -z "$seed" ] && seed=$index
    jobs+=("$entry $seed")
  done

  # the runs of a corner share its binary, a few at once, and are reported in list order
  mkdir -p "$build/results"
  rm -f "$build/results/$corner".*
  number=0
  for job in "${jobs[@]}"; do
    number=$((number + 1))
    printf '%s %s %s\n' "$number" "$corner" "$job"
  done | xargs -P "${TOP_JOBS:-2}" -L 1 bash -c 'run_entry "$1" "$2" "$3" > "$build/results/$1.$0"'
  number=0
  for job in "${jobs[@]}"; do
    number=$((number + 1))
    read -r entry seed <<< "$job"
    result=$(head -1 "$build/results/$corner.$number" 2> /dev/null)
    if [ "$result" = PASS ]; then
      record PASS "$corner" "$entry" "$seed"
    else
      record FAIL "$corner" "$entry" "$seed" "${result#FAIL }" "$build/${corner}_${entry%%:*}_$seed.log"
      tail -n +2 "$build/results/$corner.$number" 2> /dev/null
    fi
  done
done

# the operation arbiter alone, three sequencers into one bank model
dir=$build/op_arb
if [ -n "$only_corner" ]; then
  :
elif scripts/mem_gate.sh 2 --cores "$build_jobs" verilator --binary --timing --assert -j 2 --build-jobs "$build_jobs" -Wno-fatal -Wno-lint -Wno-style \
  "${coverage[@]}" --top-module sea_bank_op_arb_tb --Mdir "$dir" -o sea_bank_op_arb_tb rtl/pkg/sea_pkg.sv \
  rtl/if/sea_bank_op_if.sv rtl/common/sea_rr_arb.sv rtl/bank/sea_bank_op_arb.sv \
  rtl/check/sea_handshake_checker.sv rtl/check/sea_maint_arb_checker.sv \
  "$bench/sea_bank_op_arb_tb.sv" > "$build/build_op_arb.log" 2>&1; then
  for seed in 1 2 3; do
    log=$build/op_arb_$seed.log
    scripts/mem_gate.sh 0 --cores 1 timeout 300 "$dir/sea_bank_op_arb_tb" +seed="$seed" \
      +verilator+coverage+file+"$build/coverage/op_arb_$seed.dat" > "$log" 2>&1
    if grep -q "^RESULT op_arb PASS" "$log"; then
      record PASS arb "op_arb:$seed" "$seed"
    else
      record FAIL arb "op_arb:$seed" "$seed" "$(grep -m1 -E '^ERROR|%Error' "$log" | cut -c1-160)" "$log"
      grep -E '^ERROR|%Error|RESULT' "$log" | head -6 | sed 's/^/    /'
    fi
  done
else
  failed=$((failed + 1))
  echo "FAIL arb build"
  grep -E '%Error' "$build/build_op_arb.log" | head -10
fi

# the operation arbiter in front of the bank's operation intake
dir=$build/op_intake
if [ -n "$only_corner" ]; then
  :
elif scripts/mem_gate.sh 2 --cores "$build_jobs" verilator --binary --timing --assert -j 2 --build-jobs "$build_jobs" -Wno-fatal -Wno-lint -Wno-style \
  "${coverage[@]}" --top-module sea_bank_op_intake_tb --Mdir "$dir" -o sea_bank_op_intake_tb rtl/pkg/sea_pkg.sv \
  rtl/bank/sea_bank_pkg.sv rtl/if/sea_bank_op_if.sv rtl/common/sea_rr_arb.sv rtl/bank/sea_bank_op_arb.sv \
  rtl/bank/sea_bank_merge_fifo.sv rtl/bank/sea_bank_ops.sv rtl/check/sea_handshake_checker.sv \
  rtl/check/sea_maint_arb_checker.sv "$bench/sea_bank_op_intake_tb.sv" > "$build/build_op_intake.log" 2>&1; then
  for seed in 1 2 3; do
    log=$build/op_intake_$seed.log
    scripts/mem_gate.sh 0 --cores 1 timeout 300 "$dir/sea_bank_op_intake_tb" +seed="$seed" \
      +verilator+coverage+file+"$build/coverage/op_intake_$seed.dat" > "$log" 2>&1
    if grep -q "^RESULT op_intake PASS" "$log"; then
      record PASS arb "op_intake:$seed" "$seed"
    else
      record FAIL arb "op_intake:$seed" "$seed" "$(grep -m1 -E '^ERROR|%Error' "$log" | cut -c1-160)" "$log"
      grep -E '^ERROR|%Error|RESULT' "$log" | head -6 | sed 's/^/    /'
    fi
  done
else
  failed=$((failed + 1))
  echo "FAIL intake build"
  grep -E '%Error' "$build/build_op_intake.log" | head -10
fi

# an entry asked for that is not in the list fails
for only in "${only_entries[@]}"; do
  if [ -z "${matched[$only]:-}" ]; then
    failed=$((failed + 1))
    echo "FAIL $only_corner $only (no such entry)"
  fi
done

[ $known -gt 0 ] && echo "$known known failures, listed in $bench/known_failures.txt"
echo "bank: $passed passed, $failed failed"
[ $failed -eq 0 ]
