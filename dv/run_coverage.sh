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

if [ "$report_only" -eq 0 ]; then
  rm -rf "$out"
  mkdir -p "$out/data" "$out/build"
  echo "running the tests of make test on coverage builds (JOBS=$jobs)"
  VERILATOR=$root/dv/coverage/verilate.sh VGD_COVERAGE_DIR=$out/data VGD_COVERAGE_BUILD=$out/build \
    VGD_COVERAGE_MAKE_JOBS=$jobs JOBS=$jobs BUILD_ROOT=$out/build \
    "$root/dv/run_tests.sh" > "$out/tests.log" 2>&1
  echo $? > "$out/tests.rc"
  echo "tests took $((SECONDS - start)) s"
fi

# the verdict is coverage alone, because make test judges the tests
echo "== tests"
grep -E '^(== |FAIL|KNOWN-FAIL|failing suites)' "$out/tests.log"
tail -n 2 "$out/tests.log"

python3 -B "$root/dv/coverage/report.py" --root "$root" --out "$out"
status=$?
echo "coverage run took $((SECONDS - start)) s"
exit $status
