#!/bin/sh
# Build and run the unit testbenches: run_unit_tests.sh [name pattern]
set -u
pattern=${1:-.}
step=""
case $pattern in
  --list|--build|--run|--summary)
    step=$1
    shift
    ;;
esac
root=$(cd "$(dirname "$0")/../.." && pwd)
out=$root/build/unit
mkdir -p "$out"
cd "$root"
. scripts/reuse.sh
passed=0
failed=0

# ALY_COVERAGE=1 counts lines, branches and cover points of every build. The
# cold code that registers the points is left unoptimized, and always_comb
# blocks are kept whole, as in dv/tb/top/build.sh.
coverage=""
optimize="-O2"
make_options=""
if [ "${ALY_COVERAGE:-0}" = 1 ]; then
  coverage="--coverage-line --coverage-user -fno-split dv/coverage/scope.vlt"
  make_options="OPT_FAST=-O2 OPT_GLOBAL=-O2"
  optimize=""
  mkdir -p "$out/coverage"
  [ -n "$step" ] || rm -f "$out/coverage"/*.dat
fi

# fixed seeds of every unit test
tests="
arith arith_table   1 2
arith arith_random  1 2 3
arith arith_reset   1 2
qr    qr_random     1 2 3
qr    qr_identical  1 2
qr    qr_saturated  1 2
qr    qr_linear     1 2
qr    qr_layers     1 2
qr    qr_abort      1 2 3 4 5
qr    qr_dfts       1 2 3
qr    qr_dfts_abort 1 2 3 4
qr    qr_abort_cut  1 2 3 4
qr    qr_throughput 1
qr    qr_reset      1 2
qr    qr_gate       1 2
kb    kb_random     1 2 3
kb    kb_modulation 1 2
kb    kb_corner     1 2
kb    kb_tie        1 2
kb    kb_mixed      1 2 3
kb    kb_throughput 1
kb    kb_reset      1 2
kb    kb_gated      1 2
idft  idft_sizes    1 2 3
idft  idft_corners  1 2
idft  idft_mixed    1 2
idft  idft_abort    1 2 3 4 81 88
idft  idft_gate     1 2
idft  idft_reset    1 2
idft  idft_cycles   1
mmse  mmse_random   1 2 3
mmse  mmse_dfts     1 2 3
mmse  mmse_corners  1 2
mmse  mmse_abort    1 2 3 4
mmse  mmse_abort_cut 1 2 3 4
mmse  mmse_reset    1 2
mmse  mmse_rate     1
white white_layers  1 2
white white_sizes   1 2
white white_random  1 2 3
white white_stall   1 2 3
white white_corners 1 2
white white_abort   1 2 3
white white_reset   1 2
white white_rate    1
mmse_small mmse_random  1 2 3
mmse_small mmse_corners 1 2
mmse_small mmse_abort   1 2 3
mmse_small mmse_abort_cut 1 2 3
mmse_small mmse_reset   1 2
qr_small qr_random     1 2
qr_small qr_identical  1
qr_small qr_saturated  1
qr_small qr_linear     1
qr_small qr_abort      1 2
qr_small qr_abort_cut  1 2
qr_small qr_throughput 1
qr_small qr_reset      1
qr_small qr_gate       1 2
kb_small kb_random     1 2
kb_small kb_modulation 1 2
kb_small kb_corner     1
kb_small kb_tie        1
kb_small kb_mixed      1
kb_small kb_throughput 1
kb_small kb_reset      1
kb_small kb_gated      1
"

# RTL of one unit directory, as the large build lists it, with its checkers
sources() {
  echo rtl/pkg/aly_pkg.sv
  if [ "$1" = mmse ]; then
    grep -E "^rtl/qr/aly_(arith_tables_pkg|rsqrt|recip)\.sv" rtl/large.f
  fi
  grep "^rtl/$1/.*_pkg\.sv" rtl/large.f
  if [ -f "rtl/$1.f" ]; then
    grep -v -e "^rtl/pkg/" -e "^rtl/$1/" -e "^rtl/common/" "rtl/$1.f"
  fi
  grep "^rtl/common/" rtl/large.f
  grep "^rtl/$1/" rtl/large.f | grep -v "_pkg\.sv"
  for checker in aly_fifo_checker aly_ram_checker aly_stream_fork_checker \
    aly_$2_checker aly_$2_bind aly_common_bind; do
    echo "rtl/checkers/$checker.sv"
  done
  for extra in $3; do
    echo "rtl/checkers/$extra.sv"
  done
}

# Build one testbench; a failed build counts as a failure of its tests. A
# name ending in _small builds the same bench with the small build's
# parameters.
build() {
  name=$1
  bench=${name%_small}
  rtl_dir=$2
  checker=$3
  extra=$4
  shift 4
  echo "building $name into build/unit/$name"
  list=$out/$name.f
  sources "$rtl_dir" "$checker" "$extra" > "$list"
  for file in $(cat "$list"); do
    if [ ! -f "$file" ]; then
      echo "missing source $file"
      return 1
    fi
  done
  # remove the old binary, so a failed build cannot run stale tests
  rm -f "$out/$name/Vtb_$name" "$out/$name/coverage.stamp"
  verilator --cc --exe --assert -DALY_ASSERT $coverage \
    --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
    -f "$list" "dv/tb/$bench/tb_${bench}_top.sv" --top-module "tb_${bench}_top" \
    -CFLAGS "$optimize -std=c++17 -I$root/dv/model -I$root/dv/tb/arith" \
    --Mdir "$out/$name" -o "Vtb_$name" "$@" > "$out/$name.build.log" 2>&1
  status=$?

  # With coverage, compile the hot code of the K-best, QR and MMSE benches at
  # -O1, which takes a third less processor time than -O2 and leaves their
  # runs as fast (at -O2 gcc spends over 3 minutes on one kb file). The idft
  # and white runs lose at -O1 what their builds save, so they keep -O2.
  bench_options=$make_options
  case $bench in
    kb | qr | mmse) [ -z "$coverage" ] || bench_options="OPT_FAST=-O1 OPT_GLOBAL=-O2" ;;
  esac

  # ALY_REUSE names an earlier build/unit folder whose build of this bench
  # was copied into the output folder.
  if [ $status -eq 0 ] && [ -n "${ALY_REUSE:-}" ]; then
    keep_timestamps "$out/$name" "$ALY_REUSE/$name" "$root"

    # compile a full rebuild of a coverage copy at -O0, as dv/tb/top/build.sh does
    if [ $header_changed = 1 ] && [ -n "$make_options" ]; then
      echo "generated headers differ from $ALY_REUSE/$name, model files compiled at -O0" >> "$out/$name.build.log"
      bench_options="OPT_FAST=-O0 OPT_GLOBAL=-O2"
    fi
  fi

  [ -z "$coverage" ] || [ $status -ne 0 ] || touch "$out/$name/coverage.stamp"

  # take the job slots of scripts/pool.py when it runs this build
  if [ $status -eq 0 ]; then
    jobs="-j ${ALY_BUILD_JOBS:-2}"
    [ "${ALY_JOBSERVER:-0}" = 1 ] && jobs=""
    make -C "$out/$name" -f "Vtb_${bench}_top.mk" $jobs $bench_options >> "$out/$name.build.log" 2>&1
    status=$?
  fi
  if [ $status -ne 0 ]; then
    tail -n 20 "$out/$name.build.log"
    echo "build of $name failed, see build/unit/$name.build.log"
  fi
  return $status
}

# run one test on one seed; the QR and whitening tests also check their dump in Python
run_one() {
  name=$1
  test=$2
  seed=$3
  run=${test}_$seed
  [ "$name" = "${name%_small}" ] || run=small_$run
  log=$out/logs/$run.log
  dump=$out/logs/$run.dump
  binary=$out/$name/Vtb_$name
  mkdir -p "$out/logs"
  data=""
  [ -z "$coverage" ] || data="+coverage=$out/coverage/$run.dat"
  if [ ! -x "$binary" ]; then
    echo "testbench binary $binary not built" > "$log"
    status=1
  else
    timeout 600 "$binary" +test="$test" +seed="$seed" +dump="$dump" $data \
      +verilator+rand+reset+2 +verilator+seed+"$seed" > "$log" 2>&1
    status=$?
    [ $status -ne 124 ] || echo "TIMEOUT after 600 s" >> "$log"
    if [ $status -eq 0 ] && [ "${name%_small}" = qr ]; then
      python3 dv/tb/qr/check_qr.py "$dump" >> "$log" 2>&1
      status=$?
    fi
    if [ $status -eq 0 ] && [ "$name" = white ]; then
      python3 dv/tb/white/check_white.py "$dump" >> "$log" 2>&1
      status=$?
    fi
  fi
  [ $status -eq 0 ] || rm -f "$out/coverage/$run.dat"
  grep "RESULT" "$log" | sed "s/^/  $test $seed: /"
  if [ $status -eq 0 ]; then
    passed=$((passed + 1))
    echo "PASS $test $seed"
  else
    failed=$((failed + 1))
    reason=$(grep -m 1 -E "^(FAIL|TIMEOUT)" "$log")
    echo "FAIL $test $seed: ${reason:-$(tail -n 1 "$log")}"
  fi
}

units="arith qr qr_small kb kb_small idft mmse mmse_small white"

# build the bench of one unit directory
build_unit() {
  case $1 in
    arith) build arith qr qr "" dv/tb/arith/tb_arith.cpp ;;
    qr) build qr qr qr "aly_qr_rotate_checker aly_qr_step_checker aly_activity_counter aly_qr_activity_bind" dv/tb/qr/tb_qr.cpp ;;
    qr_small) build qr_small qr qr "aly_qr_rotate_checker aly_qr_step_checker aly_activity_counter aly_qr_activity_bind" \
      dv/tb/qr/tb_qr.cpp -GNUM_LAYERS=2 -GNUM_ANTENNAS=4 \
      -CFLAGS "-DTB_NUM_LAYERS=2 -DTB_NUM_ANTENNAS=4" ;;
    kb) build kb kb kb "aly_kb_tree_order_pkg aly_kb_level_checker aly_kb_array_checker aly_kb_prep_checker aly_kb_order_checker aly_kb_list_checker" dv/tb/kb/tb_kb.cpp ;;
    kb_small) build kb_small kb kb "aly_kb_tree_order_pkg aly_kb_level_checker aly_kb_array_checker aly_kb_prep_checker aly_kb_order_checker aly_kb_list_checker" dv/tb/kb/tb_kb.cpp \
      -GNUM_LAYERS=2 -GKBEST_MAX=8 -CFLAGS "-DTB_NUM_LAYERS=2 -DTB_KBEST_MAX=8 -DTB_NUM_ANTENNAS=4" ;;
    idft) build idft idft idft "" dv/tb/idft/tb_idft.cpp ;;
    mmse) build mmse mmse mmse "aly_mmse_gram_checker aly_mmse_finish_checker aly_mmse_apply_checker aly_mmse_ginv_checker aly_mmse_step_checker aly_mmse_step_bind" dv/tb/mmse/tb_mmse.cpp ;;
    mmse_small) build mmse_small mmse mmse "aly_mmse_gram_checker aly_mmse_finish_checker aly_mmse_apply_checker aly_mmse_ginv_checker aly_mmse_step_checker aly_mmse_step_bind" \
      dv/tb/mmse/tb_mmse.cpp -GNUM_LAYERS=2 -GNUM_ANTENNAS=4 -GDFTS_EN=0 \
      -CFLAGS "-DTB_NUM_LAYERS=2 -DTB_NUM_ANTENNAS=4 -DTB_DFTS_EN=0" ;;
    white) build white white white "" dv/tb/white/tb_white.cpp ;;
    *)
      echo "unknown unit bench $1"
      return 2
      ;;
  esac
}

# every run of one bench whose test name matches the pattern
list_runs() {
  echo "$tests" | while read -r name test seeds; do
    [ "$name" = "$1" ] || continue
    echo "$test" | grep -q -- "$2" || continue
    for seed in $seeds; do
      echo "$name $test $seed"
    done
  done
}

# Single steps for scripts/run_tests.sh and the mutants: --list prints every
# run, --build NAME builds one bench, --run NAME TEST SEED runs one test and
# leaves its result line in build/unit/logs, and --summary counts those lines.
case $step in
  --list)
    for unit in $units; do
      list_runs "$unit" .
    done
    exit 0
    ;;
  --build)
    build_unit "$1"
    exit $?
    ;;
  --run)
    run=$2_$3
    [ "$1" = "${1%_small}" ] || run=small_$run
    mkdir -p "$out/logs"
    run_one "$1" "$2" "$3" | tee "$out/logs/$run.output"
    grep -E "^(PASS|FAIL) " "$out/logs/$run.output" > "$out/logs/$run.result"
    exit 0
    ;;
  --summary)
    for unit in $units; do
      list_runs "$unit" .
    done > "$out/all.runs"
    while read -r name test seed; do
      run=${test}_$seed
      [ "$name" = "${name%_small}" ] || run=small_$run
      if grep -q "^PASS" "$out/logs/$run.result" 2>/dev/null; then
        passed=$((passed + 1))
        cat "$out/logs/$run.result"
      else
        failed=$((failed + 1))
        grep "^FAIL" "$out/logs/$run.result" 2>/dev/null || echo "FAIL $test $seed: no result"
      fi
    done < "$out/all.runs"
    echo "$passed passed, $failed failed"
    [ "$failed" -eq 0 ]
    exit
    ;;
esac

for unit in $units; do
  echo "$tests" | grep -q "^$unit .*$pattern" || continue
  build_unit "$unit"
  list_runs "$unit" "$pattern" > "$out/$unit.runs"
  while read -r name test seed; do
    run_one "$name" "$test" "$seed"
  done < "$out/$unit.runs"
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
