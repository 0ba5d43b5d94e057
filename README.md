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
  previous job and the deadbeat voltage from R, Ld, Lq, flux linkage and Ts, with the cross-coupling
  and back-EMF terms formed at 32 bits. Hysteresis reference:
  measured currents for status and capture, the current references rotated into alpha and beta for
  the fast path, the voltage applied in the last interval from the measured on-times for status and
  capture, and the hold voltage, the machine's steady voltage at the measured currents, limited and
  turned like a PI voltage, which a change to PI or deadbeat starts from. Preparation:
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
  header (`sw/sid_regs.h`) checked against the RTL's register map. PRDATA, PREADY and PSLVERR leave
  from registers, and no path runs from an input port to an output port.

The specification is `doc/interface.rst`. The review findings and the tests that cover them are in
`doc/design_review.rst`, the test plan with its cover points in `doc/test_plan.rst`, and the formal
proofs in `formal/README.rst`.

## Building and testing

The tools that run each step, and their versions, are listed in `tools/README.rst`.

| command | what it does |
| --- | --- |
| `make test` | every unit and top-level test of `dv/tests.txt` on the simulator and on Verilator, ending with `N passed, N failed` (`ONLY=a,b` selects tests) |
| `make lint` | Verilator `-Wall` and slang on the whole block, with the waivers and their reasons in `lint/verilator.vlt` |
| `make elab` | synthesis elaboration with no latch, loop, undriven or multiply driven net allowed |
| `make mutants` | the one-line RTL faults of `dv/mutants/mutants.tsv`, each against its tests |
| `make mutants-equiv` | equivalence proofs of the surviving mutants listed in `dv/mutants/equivalent.txt` |
| `make formal` | SymbiYosys proofs of the scheduler, CORDIC queue, gate stage, power manager, capture ring and hysteresis limits |
| `make coverage` | line and branch coverage of the RTL and the test plan's cover points from the Verilator runs |
| `make coverage-report` | the same report from the data of a `COVERAGE=1 make test` run; it fails on a cover point with no hit |
| `make synth` | synthesis of the whole block at the slow corner with a timing report in `build/synth` |
| `make pnr` | synthesis, layout of the whole block at both corners, equivalence of the synthesized and routed netlists with the RTL, a gate-level closed-loop test and a reset from an unknown state, and a check of the layout reports; outside continuous integration |

`bash .ci/run` installs the Python packages the tests import (NumPy, SciPy), runs lint, elab, formal and
mutants beside the test list (with coverage data), and then the coverage report.

## Measured results

| quantity | target | measured | make target |
| --- | --- | --- | --- |
| last filter output to compares in the modulator's shadow, four deadbeat axes at 200 kHz staggered a quarter period | 160 cycles | 148 cycles on every axis, measured by the testbench from the interfaces | `make test` (top_deadbeat_latency) |
| datapath clock enable at that load | at most 25% | 23.0% (longest enable 115 cycles) | `make test` (top_deadbeat_latency) |
| the same under PI | | 130 cycles, 19.0% | `make test` (top_four_axis) |
| hysteresis on one axis, deadbeat on three | 160 cycles on the deadbeat axes | 154 cycles, 20.2%; every switching change 6 cycles after its comparator output | `make test` (top_hyst_load) |
| domains enabled while parked | encoder and register domains only | 0 enabled cycles of the datapath, CORDIC, axis and capture domains over 10,096 parked cycles, counters equal to the testbench's count | `make test` (top_cap_park) |
| iq step with a matched plant, deadbeat | within 2% in two samples | 0.84% of the step two samples after it | `make test` (top_deadbeat_step) |
| dq currents and voltages against double precision, 10,000 random deadbeat jobs (4,384 on the voltage circle, 1,747 with a cross-coupling voltage at or above the DC link) | within 2 LSB | largest error id 0.50, iq 0.50, vd 1.16, vq 1.14 LSB; 0.50, 0.50, 0.88 and 0.89 LSB in the field-weakening jobs | `make test` (dp_deadbeat) |
| the same, 10,000 random PI jobs (3,684 on the voltage circle) | within 2 LSB | largest error 1.34 LSB | `make test` (dp) |
| the same, 10,000 random hysteresis-reference jobs | within 2 LSB | largest error id 0.50, iq 0.50, measured vd 0.63, vq 0.59, hold voltage v_alpha 0.79, v_beta 0.76 LSB, the worst of both simulators, with the hold on the circle in 1,021 (simulator) and 1,197 (Verilator) of the jobs | `make test` (dp_hyst_ref) |
| deadbeat program, job issue to voltage out and enable per job | 100 and 110 cycles (planning budgets) | 102 and 112 cycles, past the budgets and within the latency and enable targets above | `make test` (dp_deadbeat) |
| preparation program | chunks of at most 16 cycles | 8 chunks of 16 cycles | `make test` (dp_prepare) |
| comparator-filter output over threshold to all gates of the axis safe (all-off) | at most 10 cycles | 2 cycles, proved from every state | `make formal` (formal-prot-gates) |
| the same while the axis runs hysteresis | at most 10 cycles | 2 cycles | `make test` (top_hyst_trip) |
| driver-fault pin to all gates of the axis safe | | 4 cycles, two of them in the synchronizer | `make test` (top_corner_trip_commit, top_corner_trip_gated) |
| hysteresis current error | the specification's band plus loop-delay bound | 0.68 of the bound in the variable form, 0.988 in the limited form | `make test` (top_hyst_track_var, top_hyst_track_lim) |
| capture pre-trigger history | | 224 records before a fault trigger with 32 after, none missing or repeated | `make test` (top_cap_pretrigger) |
| CORDIC sine and cosine | at least 24 correct bits | largest error 4.8 LSB of Q2.30 | `make test` (cordic) |
| clock at the slow corner | 2.5 ns | setup slack +24 ps, layout estimate met with 22 ps to spare; 233,269 cells, 33,002 um2 | `make synth` |
| layout of the whole block, WC and BC corners at 2.5 ns | no negative slack, every net routed, no router DRC violation | setup slack +262.7 ps (WC) and +689.0 ps (BC), hold slack +9.2 ps (WC) and +3.4 ps (BC); 294,029 nets, none unrouted, 0 DRC violations; 284,882 cells and 4 macros, cell area 35,947 um2, macros 1,404 um2, die 261 x 261 um, utilization 56.6% | `make pnr` |
| synthesized netlist in the closed loop | one top-level test passes | top_pi_step passes with the netlist driving the pins and its outputs equal to the RTL's in every cycle | `make pnr` (pnr-gate-test) |
| control outputs after a reset from an unknown state | known within the specification's bound (one edge) | gate_o, sd_clk_o, pready_o, pslverr_o and irq_o known from the first reset edge | `make pnr` (pnr-gate-reset) |
| equivalence of the synthesized and routed netlists with the RTL | proved | both proved equivalent (macros compared at their pins) | `make pnr` (pnr-equiv-synth, pnr-equiv-route) |
| line and branch coverage of the RTL over every test on Verilator | 90% | 99.2% of lines and 99.3% of branches with 61 exclusions; 79 of the test plan's 84 cover points hit. That run's report failed on the other five and on a missing exclusion, because failing runs then wrote no data; the fixes have not had a full run (see known issues) | `make coverage-report` |
| mutants | every one caught, at most two waived | 41 of 45 caught, 2 proved equivalent (M31, M42), 2 waived (M03, M36) | `make mutants`, `make mutants-equiv` |
| continuous integration on a clean clone | about half an hour | 56 minutes for the last full run, with the proofs beside the test list and other runs on the machine; the proofs now run first and alone, and the run has not been timed since | `bash .ci/run` |

## Known issues

Features not built yet:

- The change from hysteresis to deadbeat is bumpless in its voltage but not within the 2% that
  `top_hyst_to_deadbeat` asks. From the carrier point of the change the modulator applies the hold
  voltage of the last hysteresis-reference job, which is the voltage the first deadbeat job predicts
  with, so iq holds over the changeover interval (0.1415, then 0.1404). The hysteresis slope ends at
  that carrier point, in the middle of the first deadbeat sample's sinc3 window, so the sample reads
  iq 0.1193 and the deadbeat law, which does not model the filter, carries the offset on: iq reads
  0.1415, 0.1404, 0.2711, 0.2395, 0.2642, 0.2450 from the first deadbeat sample of a 0.25 step, 0.0211
  above the band on the way and 0.0142 off the reference from the third sample (limits 0.005). Every
  deadbeat step shows the same filter offset at its third sample (`top_deadbeat_step`: 0.1489, 0.1355,
  0.1639 for a 0.15 step). Meeting the 2% would need a filter term in the deadbeat prediction.

Tests that fail (they run in every `make test` and are listed in `dv/known_failures.txt`):

- `top_hyst_to_deadbeat`, on both simulators, as above.

Checks not yet run in full:

- The last full run of `.ci/run` failed on the formal proofs, which ran out of time beside the test
  list, on the coverage report (five cover points without data from failing runs, and the RAM
  wrapper's missing exclusion), on Verilator runs of the reset tests and of `top_sys_hyst_holds`, and
  on `top_angle_stop`, which ran past the 900-second limit of a run on the loaded machine. After the
  fixes the reset tests and `top_sys_hyst_holds` passed on both simulators, the five cover points
  were hit, and a run's limit is 1800 seconds, but no full run has followed. The proofs now run first
  and alone; they are unchanged since the last release, in which they passed.

Weaknesses found and left:

- Synthesis margins move by tens of picoseconds from one run to the next as the tool trades slack for
  area.
- After a change from hysteresis to PI in the middle of a current step, the integrators carry the
  mid-step voltage, so iq overshoots (0.54 against a 0.35 reference) and settles at the integral rate.
  `top_hyst_to_pi` checks every PI job against the law, not the settling time, which the specification
  does not state.
- `top_hyst_track_lim` passes at 0.988 of its current-error bound. The bound takes 2/3 Vdc / L as
  the largest slope of a current, but at the test's speed the back-EMF (12.6 V) takes the beta
  current to 4.30e-5 per unit per cycle against 4.0e-5, and the modulator's own delay and noise lie
  outside D. With the modulator models started from random states in a copy of the testbench, two
  of eight runs went over the bound (1.043 and 1.003 of it). In the overshoots traced, every delay
  of the path was within the specification's.
- The specification states no overshoot bound for the recovery from saturation under deadbeat;
  `top_deadbeat_vlimit_sat` uses a bound derived from the filter window (measured 0.0054 per unit).
- Across a change of MIN_PULSE a pulse is only guaranteed the smaller of the old and new values, and
  the guarantee assumes at most one settings change between two compare transfers.
- The event tag of a sine and cosine pair is two bits wide, the number of job events of the axis
  modulo 4, as the specification gives it (Angle, speed and CORDIC, Event angles and CORDIC
  requests). It serves only to drop the pairs of replaced events, so a pair is taken for a later event
  when four job events of its axis come while it is in flight. By reading of the specification's
  CORDIC figures, a pair is in flight for at most about 160 cycles after its request is presented,
  and an output pair can be presented one event late, so this needs job events less than about 55
  cycles apart. At that rate the datapath, which is busy for 56 to 112 cycles per control job,
  cannot serve even one axis. Its slots are refilled and counted as overruns, which trip the axis
  when CAUSE_OVERRUN is enabled. The limit is therefore kept, and no test reaches it.
  The tag does not reach the capture buffer, whose records are told apart by their 16-bit job count.
- The gate-conflict trip cause cannot be reached at the top level by construction, because the
  modulator forms both requests of a leg from one switching state (specification, Protection and
  gate stage, Trip causes). The `prot` unit test drives the requests itself and checks that the cause
  is latched on every axis.
- A host reset in which the APB master abandons its transfer and starts a new window read is tested
  in the host's unit testbench only; the top-level APB master holds its transfer across a reset.
- The figures of `make pnr` come from one run on the released RTL in which the two equivalence steps
  stopped on a malformed job file; after the fix those two steps were run again alone on the same
  netlists and passed. The gate-level closed-loop test ran with the testbench before its APB master
  was moved off the clock edge, which changed no design file.
- In the gate-level run the latency monitor, the job scoreboard, the cover points and the bound
  checkers observe the RTL that runs beside the netlist; the netlist is tied to it by comparing every
  output in every cycle.
- The surviving equivalent mutants M31 and M42 are proved with Yosys's equivalence passes
  (`equiv_make`, `equiv_struct`, `equiv_simple`, `equiv_induct`) rather than eqy, whose partitioned
  run did not finish within fifteen minutes on the datapath's normaliser. M36 (a slice truncated to
  the same bits) is waived because neither run finished on the host's register arrays within twenty
  minutes, and M03 (a loop start beyond the array) is waived as before.
