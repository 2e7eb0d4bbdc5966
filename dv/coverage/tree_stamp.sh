#!/usr/bin/env bash
# hash of the sources that the tests read, which ties coverage data to the tree it came from
set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
find rtl dv -type f ! -name '*.pyc' ! -path '*/__pycache__/*' -print0 | LC_ALL=C sort -z |
  xargs -0 sha1sum | sha1sum | cut -d' ' -f1
