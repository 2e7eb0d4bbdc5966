# shared Verilator options for unit and top-level testbenches
VERILATOR=${VERILATOR:-verilator}
VERILATOR_FLAGS="--cc --exe --build -j 4 --assert -Wall -Wno-fatal --x-assign unique --x-initial unique -O2 --output-split 20000 -CFLAGS -O1"
