#!/usr/bin/env bash
# runs the tests of make test on coverage builds and reports line, branch and cover point figures
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
out=${COVERAGE_DIR:-$root/build/coverage}
jobs=${JOBS:-$(nproc)}
start=$SECONDS

report_only=0
[ "${1:-}" = --report-only ] && report_only=1

for tool in verilator verilator_coverage python3; do
  command -v "$tool" >/dev/null 2>&1 || { echo "FAIL coverage: missing tool $tool"; exit 1; }
done

# tree of links to the repository, so that scripts that build below their own root write below $out
make_tree() {
  local tree=$1 entry
  mkdir -p "$tree/build"
  for entry in "$root"/*; do
    [ "$(basename "$entry")" = build ] && continue
    ln -s "$entry" "$tree/$(basename "$entry")"
  done
}

if [ "$report_only" -eq 0 ]; then
  rm -rf "$out"
  mkdir -p "$out/data/ro" "$out/data/rw"
  make_tree "$out/ro"
  make_tree "$out/rw"

  half=$(((jobs + 1) / 2))
  export VERILATOR=$root/dv/coverage/verilate.sh

  # the unit suites and the read-only top level as make test runs them, the read-write top level beside them
  echo "running the tests of make test on coverage builds (JOBS=$jobs)"
  (
    export VGD_COVERAGE_DIR=$out/data/ro VGD_COVERAGE_MAKE_JOBS=$half JOBS=$half BUILD_ROOT=$out/ro/build
    "$out/ro/dv/run_tests.sh" > "$out/tests_ro.log" 2>&1
    echo $? > "$out/tests_ro.rc"
  ) &
  (
    export VGD_COVERAGE_DIR=$out/data/rw VGD_COVERAGE_MAKE_JOBS=$half JOBS=$half RTL_F=$root/rtl/vgd_rw.f
    "$out/rw/dv/run_top.sh" > "$out/tests_rw.log" 2>&1
    echo $? > "$out/tests_rw.rc"
  ) &
  wait
fi

echo "== tests, read-only build: unit suites and top level"
grep -E '^(== |FAIL|KNOWN-FAIL|failing suites)' "$out/tests_ro.log"
tail -n 1 "$out/tests_ro.log"
echo "== tests, read-write build: top level"
grep -E '^(FAIL|KNOWN-FAIL)' "$out/tests_rw.log"
tail -n 1 "$out/tests_rw.log"

python3 "$root/dv/coverage/report.py" --root "$root" --out "$out" --jobs "$jobs"
status=$?
echo "coverage run took $((SECONDS - start)) s"
exit $status
