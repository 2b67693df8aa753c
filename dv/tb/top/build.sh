#!/bin/sh
# Build the top-level testbench: build.sh large|small
set -e

build=${1:-large}
root=$(cd "$(dirname "$0")/../../.." && pwd)
filelist=${ALY_FILELIST:-rtl/$build.f}
checkers=${ALY_CHECKERS:-rtl/checkers.f}
case $build in
  large) set -- 4 8 2 16 273 1; default_top=aly_top ;;
  small) set -- 2 4 1 8 106 0; default_top=aly_top_small ;;
  *) echo "unknown build $build" >&2; exit 2 ;;
esac
cd "$root"
for list in "$filelist" "$checkers"; do
  if [ ! -f "$list" ]; then
    echo "file list $list not found" >&2
    exit 1
  fi
done

# link the model's sources, or a placeholder that fails every job check
model=""
for source in dv/model/*.cpp; do
  [ -f "$source" ] || continue
  grep -q "int main" "$source" && continue
  model="$model $source"
done
if [ -z "$model" ] || ! grep -q "JobResult run_job" $model; then
  echo "reference model has no run_job yet; job tests will fail"
  model="$model dv/tb/top/tb_model_missing.cpp"
fi

# the shipped small top sets its own parameters
top=${ALY_TOP:-$default_top}
params="-GNUM_LAYERS=$1 -GNUM_ANTENNAS=$2 -GNUM_ENGINES=$3 -GKBEST_MAX=$4 -GPRB_LIMIT=$5 -GDFTS_EN=$6"
[ "$top" = aly_top ] || params=""
out=${ALY_OUT:-build/top/$build}

# remove the old binary, so a failed build cannot run stale tests
mkdir -p "$out"
rm -f "$out/coverage.stamp" "$out/Valy_top"

# ALY_COVERAGE=1 counts lines, branches and cover points, and leaves a
# stamp so that a mutant copied from this build is built the same way.
coverage=""
optimize="-O2"
make_options=""
if [ "${ALY_COVERAGE:-0}" = 1 ]; then
  # Keep every always_comb block whole (-fno-split). Verilator 5.052 splits a
  # block without run-time branches into its statements, and the line
  # counter, which reads no signal, then runs only in the evaluation at time
  # 0, before the counts are cleared at reset.
  coverage="--coverage-line --coverage-user -fno-split dv/coverage/scope.vlt"
  touch "$out/coverage.stamp"

  # Leave the cold code unoptimized, because gcc spends over 15 minutes on
  # the one function that registers the large build's 20,000 coverage
  # points. Compile the hot code at -O1, which halves the build against -O2
  # and runs the tests as fast.
  optimize=""
  make_options="OPT_FAST=-O1 OPT_GLOBAL=-O2"
fi

# ALY_TRACE=1 builds a testbench that can write the unit ports of the small
# build to a VCD (+trace=FILE) for the power report.
trace=""
if [ "${ALY_TRACE:-0}" = 1 ]; then
  trace="--trace dv/power/units.vlt"
fi

echo "building $build testbench ($top) into $out${coverage:+ with coverage}${trace:+ with tracing}"
verilator --cc --exe --assert -DALY_ASSERT -DALY_ACTIVITY $coverage $trace \
  --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
  -f "$filelist" -f "$checkers" --top-module "$top" --prefix Valy_top $params \
  -CFLAGS "$optimize -std=c++17 -DTB_NUM_LAYERS=$1 -DTB_NUM_ANTENNAS=$2 -DTB_NUM_ENGINES=$3 -DTB_KBEST_MAX=$4 -DTB_PRB_LIMIT=$5 -DTB_DFTS_EN=$6 -I$root/sw -I$root/dv/model -I$root/dv/tb/top" \
  --Mdir "$out" -o Valy_top \
  dv/tb/top/tb_main.cpp dv/tb/top/tb_env.cpp dv/tb/top/tb_jobs.cpp \
  dv/tb/top/tb_reg_tests.cpp dv/tb/top/tb_job_tests.cpp \
  dv/tb/top/tb_perf_tests.cpp dv/tb/top/tb_power_tests.cpp dv/tb/top/tb_dfts_tests.cpp \
  dv/tb/top/tb_spec_tests.cpp dv/tb/top/tb_mixed_tests.cpp dv/tb/top/tb_rule_tests.cpp \
  dv/tb/top/tb_outcome_tests.cpp $model

# Generated files equal to those of ALY_REUSE, an earlier build of this
# testbench copied into the output folder, keep its timestamps, so make
# recompiles only the files that changed. A makefile names the include
# folders by their full path, so one built in another checkout, whose root
# is ALY_REUSE_ROOT, is compared with that root replaced by this one.
# Otherwise every copy would compile the Verilator runtime again.
if [ -n "${ALY_REUSE:-}" ]; then
  . "$root/scripts/reuse.sh"
  keep_timestamps "$out" "$ALY_REUSE" "$root"

  # A fault that changes a generated header recompiles every model file, so
  # a coverage copy then compiles its hot code at -O0, which takes about a
  # fifth of the processor time of -O2 and leaves the one run short. Every
  # generated header is a dependency of both precompiled headers, so these
  # are rebuilt with the same flags, as GCC requires. The testbench and
  # reference model objects do not include those headers and keep their flags.
  if [ "$header_changed" = 1 ] && [ -n "$make_options" ]; then
    echo "generated headers differ from $ALY_REUSE, model files compiled at -O0"
    make_options="OPT_FAST=-O0 OPT_GLOBAL=-O2"
  fi
fi

# Under scripts/pool.py make takes its job slots from the pool, and an
# explicit -j would turn that jobserver off.
jobs="-j ${ALY_BUILD_JOBS:-2}"
[ "${ALY_JOBSERVER:-0}" = 1 ] && jobs=""
make -C "$out" -f Valy_top.mk $jobs $make_options
