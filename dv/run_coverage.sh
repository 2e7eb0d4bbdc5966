#!/usr/bin/env bash
# reports line, branch and cover point figures from the coverage data that make test left
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
out=${COVERAGE_DIR:-$root/build/coverage}
start=$SECONDS

report_only=0
[ "${1:-}" = --report-only ] && report_only=1

for tool in verilator verilator_coverage python3; do
  command -v "$tool" >/dev/null 2>&1 || { echo "FAIL coverage: missing tool $tool"; exit 1; }
done

# the data must come from a finished run of the tests on this tree, or the tests run first
if [ "$report_only" -eq 0 ]; then
  stamp=$("$root/dv/coverage/tree_stamp.sh")
  if [ -s "$out/tree" ] && [ "$(cat "$out/tree")" = "$stamp" ] && [ -s "$out/tests.log" ]; then
    echo "reporting the data of the last test run (sources unchanged since)"
  else
    echo "no coverage data of this tree, running the tests first"
    COVERAGE_DIR=$out "$root/dv/run_tests.sh" > /dev/null 2>&1
    echo "tests took $((SECONDS - start)) s"
  fi
fi
if [ ! -s "$out/tests.log" ]; then
  echo "FAIL coverage: no test log in $out"
  exit 1
fi

# the verdict is coverage alone, because make test judges the tests
echo "== tests"
grep -E '^(== |FAIL|KNOWN-FAIL|failing suites)' "$out/tests.log"
tail -n 2 "$out/tests.log"

python3 -B "$root/dv/coverage/report.py" --root "$root" --out "$out"
status=$?
echo "coverage run took $((SECONDS - start)) s"
exit $status
