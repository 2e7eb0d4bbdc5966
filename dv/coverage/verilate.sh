#!/usr/bin/env bash
# stands in for verilator in the testbench scripts when coverage is collected
set -u
here=$(cd "$(dirname "$0")" && pwd)
real=${VGD_COVERAGE_VERILATOR:-verilator}

args=()
mdir=obj_dir
top=
prefix=
build=0
while [ $# -gt 0 ]; do
  case "$1" in
    --build) build=1 ;;
    -Mdir | --Mdir)
      mdir=$2
      args+=("$1" "$2")
      shift
      ;;
    --top-module | -top-module | --top | -top)
      top=$2
      args+=("$1" "$2")
      shift
      ;;
    --prefix | -prefix)
      prefix=$2
      args+=("$1" "$2")
      shift
      ;;
    *) args+=("$1") ;;
  esac
  shift
done
[ -n "$prefix" ] || prefix=V$top

# split the coverage set-up function, which is too large for the compiler otherwise
"$real" "${args[@]}" --coverage-line --coverage-user --output-split-cfuncs 2000 "$here/dump.cpp" || exit $?
[ "$build" -eq 1 ] || exit 0

# dump the counters from the model's destructor, because the testbenches never write them
model=$mdir/$prefix.cpp
if ! grep -q "^$prefix::~$prefix() {" "$model"; then
  echo "coverage: no destructor of $prefix in $model" >&2
  exit 1
fi
sed -i -e "/^$prefix::~$prefix() {/i void vgd_coverage_dump(VerilatedContext* context);\n" \
  -e "/^$prefix::~$prefix() {/a \ \ \ \ vgd_coverage_dump(contextp());" "$model"
make -C "$mdir" -f "$prefix.mk" -j "${VGD_COVERAGE_MAKE_JOBS:-2}"
