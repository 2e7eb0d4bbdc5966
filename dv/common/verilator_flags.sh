# shared Verilator options for unit and top-level testbenches
VERILATOR=${VERILATOR:-verilator}
VERILATOR_FLAGS="--cc --exe --build -j ${JOBS:-4} --assert -Wall -Wno-fatal --x-assign unique --x-initial unique -O2 --output-split 20000 -CFLAGS -O1"

# compiler cache, shared by the builds of one tree and by the mutant copies
if command -v ccache >/dev/null 2>&1 && [ "${VGD_CCACHE:-1}" = 1 ]; then
  verilator_flags_root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$verilator_flags_root/build/ccache}
  # paths below the tree are hashed relative to it, so that copies at other paths hit
  export CCACHE_BASEDIR=$verilator_flags_root
fi
