#!/usr/bin/env bash
set -u
here=$(cd "$(dirname "$0")" && pwd)
build=${BUILD_DIR:-$here/../../../build/unit/regs}
source "$here/../../common/verilator_flags.sh"
mkdir -p "$build"
cd "$here"

# the read-only build runs the cases under their own names, the read-write build with a suffix;
# an argument of ro or rw runs one of them
configs="ro rw"
case "${1:-}" in
  "") ;;
  ro | rw) configs=$1 ;;
  *) echo "FAIL no variant $1"; echo "0 passed, 1 failed"; exit 1 ;;
esac
passed=0
failed=0
for config in $configs; do
  write_path=0
  suffix=""
  if [ "$config" = rw ]; then
    write_path=1
    suffix=_rw
  fi
  if ! $VERILATOR $VERILATOR_FLAGS -Wno-lint -Wno-style --top-module tb_regs_top -GWRITE_PATH=$write_path \
      -Mdir "$build/obj_$config" -F files.f tb_regs.cpp -o tb_regs >"$build/build_$config.log" 2>&1; then
    tail -n 30 "$build/build_$config.log"
    echo "FAIL regs_build$suffix verilator build failed"
    failed=$((failed + 1))
    continue
  fi
  timeout 600 "$build/obj_$config/tb_regs" >"$build/run_$config.log" 2>&1
  status=$?
  grep -v -E '^[0-9]+ passed, [0-9]+ failed' "$build/run_$config.log"
  summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$build/run_$config.log" | tail -n 1)
  if [ -z "$summary" ] || { [ $status -ne 0 ] && [ $status -ne 1 ]; }; then
    echo "FAIL regs_run$suffix exited with status $status"
    failed=$((failed + 1))
  fi
  if [ -n "$summary" ]; then
    passed=$((passed + $(echo "$summary" | awk '{print $1}')))
    failed=$((failed + $(echo "$summary" | awk '{print $3}')))
  fi
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
