#!/usr/bin/env bash
set -u
here=$(cd "$(dirname "$0")" && pwd)
build=${BUILD_DIR:-$here/../../../build/unit/inb}
source "$here/../../common/verilator_flags.sh"
mkdir -p "$build"
cd "$here"

# The read-only and the read-write build run the same bench. Tests of the read-write build carry
# the prefix rw_, and one summary line counts both. An argument of ro or rw runs one of them.
variants="ro rw"
case "${1:-}" in
  "") ;;
  ro | rw) variants=$1 ;;
  *) echo "FAIL no variant $1"; echo "0 passed, 1 failed"; exit 1 ;;
esac
passed=0
failed=0
for variant in $variants; do
  defines=()
  prefix=
  if [ "$variant" = rw ]; then
    defines=(-GWRITE_PATH=1 -CFLAGS -DINB_WRITE_PATH=1)
    prefix=rw_
  fi
  log=$build/run_$variant.log
  if ! $VERILATOR $VERILATOR_FLAGS -Wno-lint -Wno-style --top-module tb_inb_top -Mdir "$build/obj_$variant" \
      -CFLAGS -std=c++17 "${defines[@]}" -F files.f tb_inb.cpp -o tb_inb >"$build/build_$variant.log" 2>&1; then
    tail -n 30 "$build/build_$variant.log"
    echo "FAIL ${prefix}inb_build verilator build failed"
    failed=$((failed + 1))
    continue
  fi
  timeout 900 "$build/obj_$variant/tb_inb" >"$log" 2>&1
  status=$?

  # The simulator prints an assertion's message before the result line of the test that it
  # stopped, so each message is moved under the next result.
  awk -v prefix="$prefix" '
    /Verilog \$stop/ { next }
    /%Error/ { held = held "     " $0 "\n"; next }
    /^(PASS|FAIL) / { print $1 " " prefix substr($0, 6); printf "%s", held; held = ""; next }
    /^     / { print }
  ' "$log"
  passed=$((passed + $(grep -c '^PASS ' "$log")))
  failed=$((failed + $(grep -c '^FAIL ' "$log")))

  # messages after the last result belong to no test
  trailing=$(awk '
    /^(PASS|FAIL) / { held = ""; next }
    /%Error/ && !/Verilog \$stop/ { held = held "     " $0 "\n" }
    END { printf "%s", held }
  ' "$log")
  run_failure=""
  if [ $status -ne 0 ] && [ $status -ne 1 ]; then
    run_failure="exited with status $status"
  elif ! grep -qE '^[0-9]+ passed, [0-9]+ failed$' "$log"; then
    run_failure="ended without its summary"
  elif [ -n "$trailing" ]; then
    run_failure="reported an error after its last result"
  fi
  if [ -n "$run_failure" ]; then
    echo "FAIL ${prefix}inb_run $run_failure"
    [ -z "$trailing" ] || echo "$trailing"
    failed=$((failed + 1))
  fi
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
