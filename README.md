# Siderite-FOC

Siderite-FOC closes the current loops of four permanent-magnet motors. Each axis has four sigma-delta
channels (three phase currents and the DC-link voltage), an encoder and Hall interface, a
center-aligned modulator with dead time and six gate outputs. The control arithmetic of all four axes
runs on one shared, microcoded datapath, scheduled per sample by deadline, and a registered trip path
overrides every gate without passing through a gated clock. The block is written in SystemVerilog for
400 MHz on ASAP7.

```
 sd_data_i[15:0] --> sid_sdm_bank --samples--> sid_sched --job--> sid_dp --v alpha/beta--> sid_pwm x4
 sd_clk_o[15:0]  <--/   |   \                    ^   ^              |    \--i refs--+          |
                        |    \--comparator-----+ |   +--sin/cos--   |               v   switch |
                        |        values, flags  | |    sid_cordic   |          sid_hyst x4 ----+
                        |                      v |         ^        +--records--> sid_cap (SRAM ring)
 drv_fault_ni[11:0] ----|-----------------> sid_prot (trip latches, gate stage) <---- gate requests
 enc/hall ----------------------------------> sid_angle --angles--+              --> gate_o[23:0]
 APB4 <--> sid_host (registers, shadow sets, capture window, interrupts) --> irq_o[4:0]
           sid_pm (clock gates, park)
```

## Features

- Sixteen sigma-delta channels with one modulator clock divider (16 to 40), sinc3 data filters (OSR 16
  to 256, decimation locked to the carrier, unsettled marking after a lock loss) and sinc comparator
  filters (order 1 to 3, OSR 8 to 32) with high and low thresholds, stuck-bit and missing-clock
  detection.
- Microcoded datapath with two pipelined 18x18 multipliers, a wide multiply on 32-bit operands and a
  pipelined adder-limiter, running four programs. PI: channel scaling, Clarke, Park, PI with
  back-calculation, cross-coupling feedforward, DC-link normalization by a Newton-Raphson reciprocal,
  a circular voltage limit by a Newton-Raphson inverse square root, and inverse Park. Deadbeat: the
  same front and back end around a one-step delay compensation with the limited voltage of the
  previous job and the deadbeat voltage from R, Ld, Lq, flux linkage and Ts. Hysteresis reference:
  measured currents for status and capture, the current references rotated into alpha and beta for
  the fast path, and the voltage applied in the last interval from the measured on-times. Preparation:
  the coefficients that need a division, by Newton-Raphson iterations, in chunks of 16 cycles between
  jobs, into a second coefficient bank that applies atomically with the rest of a committed set.
- Law changes among PI, deadbeat and hysteresis at the loop boundary, PI preloaded from the last
  applied voltage, and a restart from rest after a trip, disable or park.
- Hysteresis fast path per axis: alpha-beta errors from the comparator filters, three-level
  comparators, the sector selection and switching table in the variable-frequency and the
  limited-switching-frequency forms, minimum dwell time and a token-bucket switching-rate limit.
- Encoder decoding with glitch filter, index capture and count check, Hall decoding, speed by period
  on a shared sequential divider, electrical angle extrapolated to the sampling vertex (at most one
  count past the last edge), and a shared CORDIC with residual-angle correction.
- Earliest-deadline-first loop scheduler with overrun and missed-deadline detection judged at the
  compare write, sine and cosine pairs tagged with their event, preparation of committed sets between
  jobs, and parameter-set commit applied atomically at the loop boundary, or at once while the axis
  runs no jobs.
- Four up-down carriers with phase offsets and a common restart, four sample modes and an
  asynchronous loop timer, min-max zero-sequence injection, double-buffered compares with four load
  modes, minimum-pulse suppression at the gate, dead-time compensation and per-edge dead time.
- Protection with latched trip causes, per-cause enable and scope, all-off or low-side-short safe
  state held through disable and park, and an ungated gate stage with its own dead-time guard.
- Power manager with one clock gate per domain, operand isolation, park state and enabled-cycle
  counters.
- Capture buffer: a ring of 256 records of 128 bits on four single-port SRAM macros, software and
  fault triggers with a programmed number of post-trigger records, read through an APB window.
- APB4 host interface with shadow and active parameter sets, per-axis interrupts and a C register
  header (`sw/sid_regs.h`) checked against the RTL's register map.

The specification is `doc/interface.rst`. The review findings and the tests that cover them are in
`doc/design_review.rst`, and the formal proofs in `formal/README.rst`.

## Building and testing

The tools that run each step, and their versions, are listed in `tools/README.rst`.

| command | what it does |
| --- | --- |
| `make test` | every unit and top-level test of `dv/tests.txt` on the simulator and on Verilator, ending with `N passed, N failed` |
| `make lint` | Verilator `-Wall` and slang on the whole block, with the waivers and their reasons in `lint/verilator.vlt` |
| `make elab` | synthesis elaboration with no latch, loop, undriven or multiply driven net allowed |
| `make mutants` | the 30 one-line RTL faults of `dv/mutants/mutants.tsv`, each against its tests |
| `make mutants-equiv` | equivalence proofs of the surviving mutants listed in `dv/mutants/equivalent.txt` |
| `make formal` | SymbiYosys proofs of the scheduler, CORDIC queue, gate stage, power manager, capture ring and hysteresis limits |
| `make coverage` | line and branch coverage of the RTL from the Verilator runs |
| `make coverage-report` | the same report from the data of a `COVERAGE=1 make test` run |
| `make synth` | synthesis of the whole block at the slow corner with a timing report in `build/synth` |

`bash .ci/run` installs the Python packages the tests import (NumPy, SciPy) and runs lint, elab,
formal, mutants, test (with coverage data) and the coverage report.

## Measured results

| quantity | target | measured | make target |
| --- | --- | --- | --- |
| last filter output to compares in the modulator's shadow, four deadbeat axes at 200 kHz staggered a quarter period | 160 cycles | 145 cycles on every axis, measured by the testbench from the interfaces | `make test` (top_deadbeat_latency) |
| datapath clock enable at that load | at most 25% | 22.0% (longest enable 110 cycles) | `make test` (top_deadbeat_latency) |
| the same under PI | | 131 cycles, 19.0% | `make test` (top_four_axis) |
| hysteresis on one axis, deadbeat on three | 160 cycles on the deadbeat axes | 151 cycles, 19.5%; every switching change 6 cycles after its comparator output | `make test` (top_hyst_load) |
| domains enabled while parked | encoder and register domains only | 0 enabled cycles of the datapath, CORDIC, axis and capture domains over 10,076 parked cycles, counters equal to the testbench's count | `make test` (top_cap_park) |
| iq step with a matched plant, deadbeat | within 2% in two samples | 0.52% of the step two samples after it | `make test` (top_deadbeat_step) |
| dq currents and voltages against double precision, 10,000 random deadbeat jobs (4,450 on the voltage circle) | within 2 LSB | largest error id 0.50, iq 0.50, vd 1.51, vq 1.23 LSB | `make test` (dp_deadbeat) |
| the same, 10,000 random PI jobs (3,684 on the voltage circle) | within 2 LSB | largest error 1.34 LSB | `make test` (dp) |
| deadbeat program, job issue to voltage out and enable per job | 100 and 110 cycles (budgets) | 98 and 107 cycles | `make test` (dp_deadbeat) |
| preparation program | chunks of at most 16 cycles | 8 chunks of 16 cycles | `make test` (dp_prepare) |
| comparator-filter output over threshold to all gates of the axis safe (all-off) | at most 10 cycles | 2 cycles, proved from every state | `make formal` (formal-prot-gates) |
| the same while the axis runs hysteresis | at most 10 cycles | 2 cycles | `make test` (top_hyst_trip) |
| driver-fault pin to all gates of the axis safe | | 4 cycles, two of them in the synchronizer | `make test` (top_corner_trip_commit, top_corner_trip_gated) |
| hysteresis current error | the specification's band plus loop-delay bound | at most 0.96 of the bound | `make test` (top_hyst_track_var, top_hyst_track_lim) |
| capture pre-trigger history | | 224 records before a fault trigger with 32 after, none missing or repeated | `make test` (top_cap_pretrigger) |
| CORDIC sine and cosine | at least 24 correct bits | largest error 4.6 LSB of Q2.30 | `make test` (cordic) |
| clock at the slow corner | 2.5 ns | ideal-clock setup slack +68 ps; the layout estimate misses by 1.6 ps on one port-to-port path (see known issues); 213,063 cells, 30,541 um2 | `make synth` |
| line and branch coverage of the RTL over every test on Verilator | 90% | 99.2% of lines, 99.1% of branches, 61 exclusions with reasons (97 of 103 tests; the six capture tests that fail on Verilator give no data) | `make coverage-report` |
| mutants | every one caught, at most two waived | 37 of 41 caught, 2 proved equivalent (M31, M42), 2 waived (M03, M36) | `make mutants`, `make mutants-equiv` |

## Known issues

Features not built yet:

- `make pnr` (layout, equivalence of the routed netlist, the gate-level test from an unknown state)
  is not written.

Tests that fail (they run in every `make test` and are listed in `dv/known_failures.txt`):

- `top_cap_park`, `top_cap_pretrigger`, `top_cap_read_race`, `top_cap_reset_core`,
  `top_cap_reset_host` and `top_cap_sw_trigger`, on Verilator only: many CAP_STATUS reads and capture
  window reads return zero with no wait state, with or without a random start state, while the same
  tests pass on the simulator with every record, read and status value checked. Whether the
  testbench or the design is at fault is not found yet, so the capture figures above are the
  simulator's.

Weaknesses found and left:

- `make synth` reports the clock missed: the ideal-clock paths meet 2.5 ns, but the layout estimate
  misses by 1.6 ps on the port-to-port path from `rst_ni` to `prdata_o`, which zeroes the read data
  of a refused access. Registering the other refusal terms in the setup cycle brought it from -4.2 ps
  to -1.6 ps; applying the reset term last made it -72 ps and was dropped.
- The deadbeat accuracy holds while the cross-coupling voltages |w Ld i_d| and |w Lq i_q| stay below
  the DC-link voltage (the specification's condition). Deep field weakening at a low DC link breaks it,
  with errors up to 3.1 LSB; exact cross-coupling would cost one more dependent step and put the
  voltage out at about cycle 104, over the 100-cycle budget.
- The deadbeat program meets its budgets with little margin (voltage out at cycle 98 of 100, enable
  run 110 of 110 cycles).
- After a change from hysteresis to PI in the middle of a current step, the integrators carry the
  mid-step voltage, so iq overshoots (0.54 against a 0.35 reference) and settles at the integral rate.
  top_hyst_to_pi checks every PI job against the law, not the settling time, which the specification
  does not state.
- After a change from hysteresis to deadbeat, iq dips for a few samples (0.16, 0.26, 0.05, 0.08 for a
  0.25 step), because the modulator keeps the hysteresis switching until the first compares load while
  the prediction assumes the voltage measured over the last interval. top_hyst_to_deadbeat checks the
  current from the twelfth sample on.
- The specification states no overshoot bound for the recovery from saturation under deadbeat;
  top_deadbeat_vlimit_sat uses a bound derived from the filter window (measured 0.0054 per unit).
- Across a change of MIN_PULSE a pulse is only guaranteed the smaller of the old and new values, and
  the guarantee assumes at most one settings change between two compare transfers.
- The wrap of the records' 16-bit loop counter is not tested (65,536 jobs of one axis).
- No top-level test refills a slot while its sine and cosine pair is in flight. The case is run by the
  scheduler's unit test, and the scheduler's bound checker, which runs in every top-level test, asserts
  that the angles of every issued job belong to its own event.
- The surviving equivalent mutants M31 and M42 are proved with Yosys's equivalence passes
  (`equiv_make`, `equiv_struct`, `equiv_simple`, `equiv_induct`) rather than eqy, whose partitioned
  run did not finish within fifteen minutes on the datapath's normaliser. M36 (a slice truncated to
  the same bits) is waived because neither run finished on the host's register arrays within twenty
  minutes, and M03 (a loop start beyond the array) is waived as before.
- Synthesis margins move by tens of picoseconds from one run to the next as the tool trades slack for
  area.
- The APB checker's cover point for a wait state is hit only by capture window reads, whose tests
  fail on Verilator, so the coverage data does not count it.
