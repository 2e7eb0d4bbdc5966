# Findings from the top-level tests

Each entry is a failure of a top-level test against the interface
specification: the stimulus, what the specification requires, and what was
seen. Entries are in the order they were found. The tests named here stay in
`dv/tests/top/tests.list`, marked as known failures, until the design or the
specification is changed.

## 1. Outputs high in the first cycles of reset

- Stimulus: `vgd_top_tb --test reset_quiet_power_up --seed 1`. The model starts
  from random state (`+verilator+rand+reset+2`) with `rst_n` low from the first
  cycle. The same happens in every test at power-up, because the bound top-level
  checker (`reset_quiet_a`, `reset_irq_a`) samples the first rising edge.
- Expected: "While `rst_n` is low every valid and ready output is low" and
  `irq_group` is zero (Clock, reset and builds).
- Seen: in cycle 0, before any edge, `s_axil_bvalid`, `ats_tcpl_ready` and
  others are high and `irq_group` is non-zero; `s_axil_bvalid` is still high in
  cycle 1, after the first edge with `rst_n` low. From the second edge on every
  output is low. `reset_quiet_mid_traffic` sees `ats_tcpl_ready` high in the
  first cycle of a reset asserted under traffic.
- Note: a registered output cannot meet the rule before the first edge unless
  it is gated by `rst_n`.
- Closed: Clock, reset and builds now states the rule from the second rising
  edge with `rst_n` low. Every test checks it from there, and the two tests of
  the earlier rule were removed.

## 2. Inbound checker fires in reset

- Stimulus: any test, power-up from random state with `rst_n` low.
- Expected: no assertion fails while reset is applied.
- Seen: `rtl/inb/vgd_inb_checker.sv:81` fails at cycle 1 (time 10), in the
  first cycles of reset.
- Closed: not seen with the design of the reset-rule change; every test now
  runs past reset.

## 3. Inbound write path below 28 GB/s

- Stimulus: `vgd_top_tb --test throughput_warm --seed 32`. Eight drives at
  100 us (33,300 cycles) latency stream 4 KiB commands as aligned 256-byte
  bursts (two beats, AxSIZE 7) into HBM. The ATC is warmed by one-block reads of
  every page first. The link offers 84.5 bytes per cycle of data and presents
  each burst's W beats together with its AW. m_mem never stalls.
- Expected: 28 GB/s absorbed with WREADY low on under 1% of cycles (Targets of
  the requirements).
- Seen: over a 30,000-cycle window, 26.7 GB/s with WREADY low on 35% of cycles,
  all of them with WVALID high and AWREADY never low. The port takes about two
  beats in three cycles, which fits one idle cycle per burst.
- Closed: with the current design the same run absorbs the 28.14 GB/s offered
  with WREADY never low while WVALID is high.

## 4. Boundary checker refuses an unaligned single-beat burst (checker, not design)

- Stimulus: `vgd_top_tb --test example_descriptor --seed 1 --log-axi`. A drive
  writes a burst of 64 bytes at window offset 0xfc0 (AxSIZE 7, one beat), and
  the bridge forwards it as `m_mem` AW 0x1004000fc0, AWLEN 0, AWSIZE 7.
- Expected: legal. An INCR burst's first beat runs from its start address to the
  next 128-byte boundary, so this beat covers 0xfc0 to 0xfff and stays inside
  the 4 KiB page.
- Seen: `dv/checkers/vgd_axi_master_checker.sv:133` (`aw_4k_a`) fails, because
  it adds (AWLEN + 1) << AWSIZE to the unaligned address. Every top-level test
  that makes such a burst stops there; the same form is used by `ar_4k_a`. The
  memory models compute the last beat address from the aligned start and find
  no crossing.
- Closed: the checker now measures from the beat-aligned start address.

## 5. Splitter assertion on a tag free

- Stimulus: `vgd_top_tb --test backpressure_m_up --seed 16` (random requests on
  four rings, m_up refusing AW and W on 85% of cycles), also
  `throughput_cold --seed 33` (one-block requests on eight rings and eight
  drives, no back-pressure), `backpressure_s_axi_responses --seed 17`,
  `backpressure_m_mem --seed 15`, `commands_in_flight_1024 --seed 23` and
  `concurrent_large_requests --seed 25`.
- Expected: no assertion fails; every request completes.
- Seen: `rtl/split/vgd_split_checker.sv:81` (`a_tag_free_in_use`) fails, at
  cycle 5,896 in the first case and 3,773 in the second, while commands are
  completing on several drives. No port-level error was seen before it.
- Closed: every one of these runs passes with the current design.

## Power manager and Q-channel

The entries below come from the power tests in `dv/tests/top/power.cpp`. The
bound monitor `vgd_top_power_monitor` checks the Q-channel rules and the clock
enables in every test, and the tests read the enables it exposes.

### P1. The environment leaves `qreqn` at a random value (testbench)

- Stimulus: every top-level test that does not drive `qreqn` itself. The model
  starts with `+verilator+rand+reset+2`, which gives each top-level input a
  random value, and `Env` never drives `qreqn`.
- Expected: the controller holds `qreqn` high when reset ends and lowers it only
  to ask for a stop (Power).
- Seen: by reading the generated model, `qreqn` gets a random reset value. With
  the power manager in, a seed that starts `qreqn` low asks for a stop at the
  first idle cycle, and the environment then fails on the low ready outputs.
- Note: `Env` should set `dut_->qreqn = 1` in its constructor. A test that drives
  `qreqn` from a model of its own still overrides it every cycle.

### P2. The environment requires ready outputs high while stopped (testbench)

- Stimulus: any stop accepted by the bridge, for example `power_qchannel`.
- Expected: every ready output is low while stopped, including `ats_tcpl_ready`
  and the B and R readys of `m_mem` and `m_up` (Power, and `m_mem` in Ports).
- Seen: `Env::check_ready_out_of_reset` fails in every cycle out of reset with
  one of them low, so it fails in the stopped state.
- Note: the check should be skipped while `qacceptn` is low and in the cycle
  after it rises. Until then `power.cpp` clocks the stopped cycles and the exit
  cycle itself, driving and sampling every model in the environment's order,
  with the environment's cycle count held.

### P3. The bridge never goes idle, so no clock closes

- Stimulus: `power_policy_register --seed 307`, `power_wake --seed 302` and a
  probe run after reset with no register written. No input valid is offered and
  no output valid is pending for 2,000 cycles, before and after bring-up, with
  POWER_POLICY hysteresis at its reset value of 256 and at 4.
- Expected: a unit's clock closes once the unit and every unit that sends to it
  have been idle for the hysteresis, and after 2,000 idle cycles at least 95% of
  the flop bits are behind a closed gate (Power).
- Seen: the clock enables read 0x3ef (only the ATS engine's clock closes) and
  `qactive` stays high in every cycle. `power_policy_register` fails with every
  clock open after hysteresis 4 plus 200 idle cycles, and `power_wake` with the
  inbound clock open after 2,000 idle cycles.
- Closed: with the current power manager and unit idle outputs,
  `power_idle_gating` measures 99.9% and both tests pass their gating checks.

### P4. A stop is denied at an idle bridge

- Stimulus: `power_qchannel --seed 303`, `power_atc_retained --seed 305`,
  `power_atc_flushed --seed 306`, `power_reset_quiesced --seed 308` and
  `power_qchannel_race --seed 304`. Traffic has drained, every outside model is
  idle, 300 more cycles pass, and then `qreqn` falls with no valid offered.
- Expected: the bridge accepts, because nothing is in flight and no valid is
  offered (Power, run state).
- Seen: `qdeny` rises in the next cycle. The race test sees a deny for a
  doorbell offered one cycle after the fall of `qreqn`, where the bridge must
  already be stopping. `power_random_quiesce --seed 310` is denied every time.
  P3 is the likely cause, since `qactive` shows a unit busy.
- Closed for the stops after traffic: with the current design these tests
  accept once traffic has drained. The stops that are still denied are in P7.

### P5. Idle gating far below the target

- Stimulus: `power_idle_gating --seed 301`. Thirty random requests on three
  rings complete, the outside models go idle, and 2,000 idle cycles pass with
  POWER_POLICY at its reset value.
- Expected: at least 95% of the flop bits, counted from the per-unit flop table
  of synthesis, are behind a closed clock gate (Power).
- Seen: `FIGURE idle_gating: 7.9% of 158521 flop bits gated after 2,000 idle
  cycles (target 95%)`. Only the ATS engine's clock is closed. P3 is the likely
  cause.
- Closed: the same run now gives `FIGURE idle_gating: 99.9% of 158521 flop bits
  gated after 2,000 idle cycles (target 95%)`.

### P6. The master-port checker requires response readys while stopped (checker)

- Stimulus: every power test that stops the bridge (`power_qchannel`,
  `power_wake`, `power_atc_retained`, `power_atc_flushed`,
  `power_reset_quiesced`, `power_qchannel_race`, `power_random_quiesce`,
  `power_idle_after_bring_up`).
- Expected: `m_mem_bready`, `m_mem_rready`, `m_up_bready` and `m_up_rready` are
  high out of reset while the bridge is not stopped, and low while it is stopped
  (Ports, and Power).
- Seen: `response_ready_a` in `vgd_axi_master_checker` asserts both readys in
  every cycle out of reset, so it fails at the first stopped cycle of each of
  these tests.
- Note: the checker needs a `stopped` input, connected to `!qacceptn` by the
  top-level checker, and the property `rst_n && !stopped |-> bready && rready`.
  With that change applied to a local copy, `power_qchannel`, `power_wake`,
  `power_atc_retained`, `power_atc_flushed`, `power_reset_quiesced` and
  `power_random_quiesce` pass. The tests stay listed as known failures until
  the checker is changed.

### P7. Stops denied for hundreds of cycles after the last transfer

- Stimulus: `power_idle_after_bring_up --seed 311` asks for a stop 300 cycles
  after the last register write of bring-up, with no descriptor posted.
  `power_qchannel_race --seed 304` waits for the outside models to go idle and
  400 more cycles after each race case, and then checks `qactive`.
- Expected: a stop is accepted when nothing is in flight and no valid is
  offered (Power, run state). Neither bring-up nor a finished request leaves a
  request, command, translation, invalidation, page request or access open.
- Seen: after bring-up the stop is denied with `qactive` high and the clocks of
  the splitter, ATC, ATS engine, inbound router and completion engine open.
  `qactive` falls 287 cycles later. In the race test, after the doorbell case
  that raced one cycle ahead of `qreqn` and its request had completed, `qactive`
  is still high 400 cycles later with every clock but the ATS engine's open, and
  falls 291 cycles after that. Both were seen with the master-port checker
  change of P6 applied locally.
