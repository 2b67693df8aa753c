#!/bin/sh
# Model self-checks

set -u
root=$(cd "$(dirname "$0")/../../.." && pwd)
build="$root/build/model"
flags="-std=c++17 -O2 -Wall -Wextra -I$root/dv/model -I$root/dv/tests/model"
mkdir -p "$build"
passed=0
failed=0

# build one program and report a compile failure as a failed check
compile() {
  name=$1
  shift
  echo "building $name"
  if g++ $flags -o "$build/$name" "$@"; then
    return 0
  fi
  echo "FAIL build of $name"
  failed=$((failed + 1))
  return 1
}

# run one check and count it
run() {
  name=$1
  shift
  echo "running $name"
  if "$@"; then
    passed=$((passed + 1))
  else
    echo "FAIL $name"
    failed=$((failed + 1))
  fi
}

compile test_arith "$root/dv/tests/model/test_arith.cpp" && run test_arith "$build/test_arith"
compile test_kbest "$root/dv/tests/model/test_kbest.cpp" && run test_kbest "$build/test_kbest"
compile test_maxlog "$root/dv/tests/model/test_maxlog.cpp" && run test_maxlog "$build/test_maxlog"
compile test_units "$root/dv/tests/model/test_units.cpp" && run test_units "$build/test_units"
compile test_job "$root/dv/tests/model/test_job.cpp" "$root/dv/model/aly_model.cpp" &&
  run test_job "$build/test_job"
compile test_idft "$root/dv/tests/model/test_idft.cpp" && run test_idft "$build/test_idft"
compile idft_cli "$root/dv/tests/model/idft_cli.cpp" &&
  run check_idft python3 "$root/dv/tests/model/check_idft.py" "$build/idft_cli" "$build/idft"
compile test_dfts "$root/dv/tests/model/test_dfts.cpp" "$root/dv/model/aly_model.cpp" &&
  run test_dfts "$build/test_dfts"
compile aly_model_cli "$root/dv/model/aly_model_cli.cpp" "$root/dv/model/aly_model.cpp" &&
  run check_cli python3 "$root/dv/tests/model/check_cli.py" "$build/aly_model_cli" "$build/cli"
compile aly_qam_table "$root/dv/tests/qam/aly_qam_table.cpp" &&
  run check_qam python3 "$root/dv/tests/qam/check_qam.py" "$build/aly_qam_table"

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
