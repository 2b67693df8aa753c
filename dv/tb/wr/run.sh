#!/bin/sh
# Build and run the aly_wr random traffic test: run.sh [seed ...]
set -e
root=$(cd "$(dirname "$0")/../../.." && pwd)
out=$root/build/wr_unit
cd "$root"
mkdir -p "$out"

# build the unit with its checker bound
echo "tb_wr: building into $out"
verilator --binary --timing --trace --assert -DALY_ASSERT -Wno-fatal -Wno-lint -Wno-style \
  -j "${ALY_BUILD_JOBS:-2}" --top-module tb_wr_top --Mdir "$out/obj" -o tb_wr \
  rtl/pkg/aly_pkg.sv rtl/wr/aly_wr_pkg.sv rtl/common/aly_fifo.sv rtl/common/aly_ram_1r1w.sv rtl/common/aly_skid.sv \
  rtl/wr/aly_wr_demap.sv rtl/wr/aly_wr_packer.sv rtl/wr/aly_wr_issue.sv rtl/wr/aly_wr_wdata.sv \
  rtl/wr/aly_wr.sv rtl/checkers/aly_wr_checker.sv rtl/checkers/aly_wr_bind.sv \
  rtl/checkers/aly_skid_checker.sv rtl/checkers/aly_fifo_checker.sv rtl/checkers/aly_ram_checker.sv \
  rtl/checkers/aly_common_bind.sv \
  dv/tb/wr/tb_wr_top.sv > "$out/build.log" 2>&1

# run each seed
failed=0
for seed in ${*:-1 2}; do
  echo "tb_wr: seed $seed"
  if "$out/obj/tb_wr" +verilator+seed+"$seed" > "$out/seed_$seed.log" 2>&1 &&
     grep -q "PASS" "$out/seed_$seed.log"; then
    echo "tb_wr: seed $seed passed"
  else
    echo "tb_wr: seed $seed failed, log in $out/seed_$seed.log"
    failed=1
  fi
done
exit $failed
