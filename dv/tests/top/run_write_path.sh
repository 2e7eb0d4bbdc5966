#!/usr/bin/env bash
# the write-path tests of the read-write build, as one test for the mutant table, or those named
set -u
root=$(cd "$(dirname "$0")/../../.." && pwd)
build=${BUILD_DIR:-$root/build/write_path}
mkdir -p "$build"

cat > "$build/write_path.list" <<'LIST'
write_example 501
write_read_mixed 504
write_read_error 509
write_inv_in_flight 511
write_source_not_present 512
write_refused_reads 514
write_random 517
LIST

# only the tests named as arguments, if any
if [ $# -gt 0 ]; then
  for test in "$@"; do
    if ! grep -q "^$test " "$build/write_path.list"; then
      echo "FAIL no write-path test $test"
      echo "0 passed, 1 failed"
      exit 1
    fi
  done
  pattern=$(printf '^%s |' "$@")
  grep -E "${pattern%|}" "$build/write_path.list" > "$build/selected.list"
  mv "$build/selected.list" "$build/write_path.list"
fi

BUILDS=rw BUILD_DIR=$build/top TEST_LIST_RW=$build/write_path.list JOBS=${JOBS:-4} \
  "$root/dv/run_top.sh"
status=$?

# the mutant runner tells a build error from a failing test by a tb_ binary in BUILD_DIR
if [ -x "$build/top/rw/obj/vgd_top_tb" ]; then
  cp "$build/top/rw/obj/vgd_top_tb" "$build/tb_top_rw"
fi
exit "$status"
