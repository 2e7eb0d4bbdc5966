#!/usr/bin/env bash
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
build=${BUILD_DIR:-$root/build/ref}
mkdir -p "$build"

${CXX:-g++} -std=c++17 -O1 -g -Wall -Wextra -Werror \
  -I "$root/dv/tb/ref" -I "$root/dv/tb/agent" -I "$root/dv/tb/common" \
  "$root/dv/tb/ref/selftest.cpp" "$root/dv/tb/ref/ref_model.cpp" "$root/dv/tb/ref/scoreboard.cpp" \
  "$root/dv/tb/agent/page_table.cpp" -o "$build/selftest"

"$build/selftest"
