Reorder buffer tests (vgd_wrp_rob)
==================================

The unit testbench of the write-path reorder buffer (``dv/unit/wrp_rob/run.sh``)
drives ``vgd_wrp_rob`` with its default of 128 beats on the simulator and checks
every output against a transaction-level model written from the port list and
rules of the Reorder buffer document. The model takes nothing from the design's
source. The testbench builds the unit with the package and library files, every
``rtl/wrp/vgd_wrp_rob*.sv`` file, and the unit's checker and bind when they exist,
so an assertion that fires in the checker fails the test.

Stimulus
--------

The testbench plays the write path. A read offered on the allocation port is held
with its payload until ``alloc_ready`` takes it, and the model then records its
beats at ``alloc_index`` onward. Each beat is given its fill port when the read is
made. Data beats go to port 0 or 1 with random data and a response that is OKAY
with a few errors mixed in. Beats without data go to port 2 with OKAY or SLVERR.
Every beat of a refused read (``alloc_refused`` set) is filled on port 2 with
SLVERR. A beat is filled once, after a random delay counted from the cycle after
its allocation (only fill_in_alloc_cycle fills earlier), in oldest, youngest or
random order, and each port takes at most one fill per cycle. The fill ports carry
random index, data and response while their valid is low. ``beat_ready`` is held
high, toggled at random or held low for long stretches.

Checks
------

=============================== ===================================================
Check                           Failure
=============================== ===================================================
head beat in full               ``beat_valid`` with the head beat not yet filled, or
                                with an id, data, resp, last or refused that differs
                                from the model (port 2 beats carry zero data)
beat order                      a beat offered with nothing allocated, checked in
                                every cycle ``beat_valid`` is high
valid held                      ``beat_valid`` withdrawn before the beat was taken
head progress                   a filled head beat not offered within 32 cycles of
                                ``beat_ready``
allocation                      an allocation whose beats cover a beat still held
free space                      ``alloc_ready`` low for more than 16 cycles while a
                                read is offered and at least 4 beats are free
capacity                        more than 128 beats held
empty                           ``empty`` high while a beat is held, or low more than
                                4 cycles after the last beat left
reset                           ``beat_valid`` high or ``empty`` low in the first
                                cycle after reset
checker                         an assertion of the bound checker
watchdog                        the buffer not drained within the test's cycle limit
=============================== ===================================================

A beat may leave in the same cycle as its fill. The 32, 16 and 4 cycle limits are
the testbench's own slack for a pipelined design and are not specified by the
unit document.

Tests
-----

Each test has a fixed seed and ends by draining the buffer.

=================== ===============================================================
Test                Stimulus
=================== ===============================================================
single_reads        one read at a time, 1 to 4 beats, on each fill port, then mixed
fill_reverse        2 to 20 reads allocated, then filled youngest first, 20 rounds
fill_random_order   fills in random order with delays of up to 60 cycles
three_fills         fills on all three ports in one cycle, at least 200 such cycles,
                    and over 100 cycles each with ports 0 and 1 on indexes of equal
                    and of different parity
zero_port           port 2 fills mixed with data fills, then port 2 alone
full_buffer         reads of each length mix without fills until ``alloc_ready``
                    falls with at least 125 beats held, held 50 cycles, then filled
wrap                random traffic until 40 turns of the buffer (5,120 beats)
ready_stretch       ``beat_ready`` low for 50 to 300 cycles, high for 1 to 40
ready_random        ``beat_ready`` high in 50, 10, 90 and 30 percent of cycles
refused             refused reads mixed with forwarded reads, then only refused
same_id             a read offered in every cycle, all with one id
different_ids       a read offered in every cycle, each id one above the last
throughput          ready high and fills ahead of the head: 4,000 cycles each of
                    four-beat, one-beat and mixed reads must give 4,000 beats
reset_traffic       reset of 1 to 3 cycles under traffic, 30 times, with a read
                    offered in the first cycle after reset and taken within 16
random_1 to _3      settings changed at random every 2,000 cycles, 40,000 cycles
fill_in_alloc_cycle a refused read filled on port 2 in its own allocation cycle
random_state        the same stimulus from four random power-up states
=================== ===============================================================

Every test starts from a random power-up state (the simulator's random reset
values, with a fixed seed). The simulator has no X, so random_state stands in for an X check.
It runs 3,000 cycles of traffic after two reset cycles from four power-up states
and fails if the outputs differ in any cycle (``alloc_ready``, ``beat_valid``,
``empty``, ``alloc_index`` when taken and the beat when valid).

The unit document neither allows nor forbids a fill in the allocation cycle.
fill_in_alloc_cycle covers it because ``alloc_index`` is valid in that cycle and a
write path can answer a refused read at once.

Running
-------

``dv/unit/wrp_rob/run.sh`` builds under ``$BUILD_DIR`` and prints one PASS or FAIL
line per test and a summary line. ``ROB_TEST`` selects a single test, and
``ROB_LOG`` prints every allocation, fill and beat. ``ROB_SEED`` moves every test
to another set of seeds. ``ROB_RTL`` names another folder to take the unit's files
from, so the testbench can be run on a copy of the design with a planted bug.
``make test`` runs it with the other unit testbenches.
