# Siderite-FOC

Siderite-FOC closes the current loops of four permanent-magnet motors. Each axis has four sigma-delta
channels (three phase currents and the DC-link voltage), an encoder and Hall interface, a
center-aligned modulator with dead time and six gate outputs. The control arithmetic of all four axes
runs on one shared, microcoded datapath, scheduled per sample by deadline, and a registered trip path
overrides every gate without passing through a gated clock. An axis that drives no motor can lend its
channels to two resolvers, and a motor axis can take its angle from one of them. The block is written
in SystemVerilog for 400 MHz on ASAP7.

```
 sd_data_i[15:0] --> sid_sdm_bank --samples--> sid_sched --job--> sid_dp --v alpha/beta--> sid_pwm x4
 sd_clk_o[15:0]  <--/   |  |  \                  ^   ^              |    \--i refs--+          |
                        |  |   \--comparator---+ |   +--sin/cos--   |               v   switch |
                        |  |       values, flags | |    sid_cordic   |          sid_hyst x4 ----+
                        |  |                     v |         ^        +--records--> sid_cap (SRAM ring)
 drv_fault_ni[11:0] ----|--|----------------> sid_prot (trip latches, gate stage) <---- gate requests
 enc/hall --------------|--|----------------> sid_angle --angles--+              --> gate_o[23:0]
                        |  |  lent pairs            ^ resolver angle, valid, fault
                        |  +-------------> sid_rdc -+  (excitation, marks, tracking)
                        +--------marks----/    \--> res_exc_o, res_exc_en_o
 APB4 <--> sid_host (registers, shadow sets, capture window, interrupts) --> irq_o[4:0]
           sid_pm (clock gates, park)
```

This is release 1.2: release 1.1, which added the resolver interface to release 1.0, with the
sensorless observer. The measured results below were taken on this RTL, and the known issues list
what stands: requirement figures that are missed, tests that fail, and weaknesses found and left.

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
  and back-EMF terms formed at 32 bits, and a correction of each sample by the sinc3 window's share
  of the last voltage step (a share field that software sets from OSR, divider and sample interval,
  off at 0). Hysteresis reference:
  measured currents for status and capture, the current references rotated into alpha and beta for
  the fast path, the voltage applied in the last interval from the measured on-times for status and
  capture, and the hold voltage, the machine's steady voltage at the measured currents, limited and
  turned like a PI voltage, which a change to PI or deadbeat starts from. Preparation:
  the coefficients that need a division, by Newton-Raphson iterations, in chunks of 16 cycles between
  jobs, into a second coefficient bank that applies atomically with the rest of a committed set.
- Law changes among PI, deadbeat and hysteresis at the loop boundary, PI preloaded from the last
  applied voltage, and a restart from rest after a trip, disable or park. From the carrier point of a
  change from hysteresis the modulator applies the hold voltage of the last hysteresis-reference job
  until the first compares of the new law load, so the first PI or deadbeat job starts from the
  voltage that is applied. The hold needs R, Ld, Lq, flux linkage and speed in the set that is active
  under hysteresis.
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
- Power manager with one clock gate per domain, operand isolation, a park state entered once the
  datapath, the angle unit, the CORDIC and the resolver unit's observer work are idle, and
  enabled-cycle counters.
- Capture buffer: a ring of 256 records of 128 bits on four single-port SRAM macros, software and
  fault triggers with a programmed number of post-trigger records, read through an APB window.
- Resolver interface: an axis held disabled lends its channel pairs to two resolvers (at most two
  lending axes), one excitation from a quarter-wave table through a second-order modulator on
  `res_exc_o` with its amplifier enable `res_exc_en_o`, a committed excitation set (period, OSR and
  phase delay per resolver) applied at a positive peak, demodulation marks at the peak plus the phase
  delay plus the filter's group delay, and `sid_rdc` with a queue (now eight, shared with the
observer slots), a 20-iteration vectoring
  CORDIC and a type-II tracking loop per resolver that predicts by the cycles counted since the last
  used stamp. Angle valid after a run of good updates, an acquisition time-out, magnitude, rail,
  DC-level (held until a negative-peak check passes), tracking-error, speed and channel checks raised
  as the motor axis's position-sensor fault,
  and no job of an axis until its resolver is valid. The angle unit turns the resolver angle into the
  electrical angle by the pole-pair ratio and offset, extrapolated from the stamp. Each axis domain is
  split into a filter and a modulator domain, and a resolver domain holds `sid_rdc`.
- Sensorless source: an observer of the extended back EMF of a salient
  machine in the stationary frame runs in the PI, deadbeat and hysteresis-reference programs of a
  sensorless axis. Each job predicts the current at its sample from the states of the previous sample
  and the voltage between the two samples' window centres, which the modulator measures as on-times
  between carrier points, and corrects with the measured current (after the filter-share correction).
  The estimated EMF turns by the tracked speed times Ts through a series for sine and cosine, and the
  entry, turned back by half that turn, goes to one of four observer slots of `sid_rdc`, which
  serves them with the resolvers from a queue of eight through the vectoring CORDIC and a type-II loop
  per slot. The angle unit's mode machine per axis starts the motor on a forced angle (alignment,
  then a ramp to a signed target), hands over to the observer angle with an offset that it slews to
  zero, returns to the forced angle below the low speed, and enters LOST when the slot loses its
  validity at speed or the start times out, each raising one position-sensor cause. Events skipped
  for an invalid angle are gate skips, counted apart and outside the missed-deadline run, and the
  gates are all-off while the angle is not valid. A sensorless axis can sample asynchronously: its
  samples stay at the carrier points, the observer steps once per delivered sample, and a job after a
  lost sample re-seeds it.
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
| `make mutants-equiv` | eqy proofs, on the unit that holds each, of the surviving mutants listed in `dv/mutants/equivalent.txt` |
| `make formal` | SymbiYosys proofs of the scheduler, CORDIC queue, gate stage, power manager, capture ring, hysteresis limits, the resolver unit's sample service and the angle unit's CORDIC requests in park |
| `make coverage` | line and branch coverage of the RTL and the test plan's cover points from the Verilator runs |
| `make coverage-report` | the same report from the data of a `COVERAGE=1 make test` run; it fails on a cover point with no hit |
| `make synth` | synthesis of the whole block at the slow corner with a timing report in `build/synth` |
| `make pnr` | synthesis, layout of the whole block at both corners, equivalence of the synthesized and routed netlists with the RTL, a gate-level closed-loop test and a reset from an unknown state, and a check of the layout reports; outside continuous integration |

`bash .ci/run` installs the Python packages the tests import (NumPy, SciPy), runs lint, elab, formal and
mutants beside the test list (with coverage data), and then the coverage report. The run is bound by
processor time, and the top-level tests on both simulators are most of it. The runner builds one
Verilator model per testbench and starts the longest waiting task first, and the top-level model gets
every job and the normal priority. The test programs, most of the generated code of the larger
testbenches, are compiled without optimization and the design at -O1 (models whose runs are short
entirely without), and the simulator's run-time objects are compiled once per run.
`rdc_track_random` runs as four shards with seeds of their own, whose largest errors the runner
reports and checks under the test's own name. Each line of `dv/known_failures.txt` waives one
failing check of one run, named by a pattern of the check's message. A listed run counts as a known
failure only when it ran to its verdict, each of its failed checks matches one of its lines and the
verdict counts no other error. Any other failure of it fails, and a listed run that passes prints as
a stale entry. A mutant's tests run shortest first and stop at the first failure that is not a
listed known failure, and the mutants with the longest tests start first. Each step prints its
duration, and the line before the tally gives the whole run.

## Measured results

| quantity | target | measured | make target |
| --- | --- | --- | --- |
| last filter output to compares in the modulator's shadow, four deadbeat axes at 200 kHz staggered a quarter period | 160 cycles | 156 cycles at worst over 60 configurations: event delays on and between modulator ticks and at the group delay, all four stagger orders and the divider and OSR pairs 16/25, 16/125, 25/16, 40/25 and 40/50 (a sample event on a modulator tick is the worst case); SCHED_LATENCY equal to the testbench's figure from the interfaces; 149 cycles at the delay of `top_deadbeat_latency` | `make test` (top_latency_sweep, top_deadbeat_latency) |
| datapath clock enable at that load | at most 25% | 24.2% at every configuration (longest enable 121 cycles) | `make test` (top_latency_sweep, top_deadbeat_latency) |
| the same under PI | | 125 cycles, 19.0% | `make test` (top_four_axis) |
| hysteresis on one axis, deadbeat on three | 160 cycles on the deadbeat axes | 155 cycles, 22.9%; every switching change 6 cycles after its comparator output | `make test` (top_hyst_load) |
| domains enabled while parked | encoder and register domains only | 0 enabled cycles of the datapath, CORDIC, filter, modulator, resolver and capture domains over 10,106 parked cycles, counters equal to the testbench's count | `make test` (top_cap_park) |
| a park written in any cycle around the events of one PI axis (synchronous, asynchronous, samples at both vertices), of four axes of mixed laws (472 rounds at spread and targeted moments), and of a sensorless axis over a whole sample interval (2,000 points with and 2,000 without a resolver on) | the same | no CORDIC and no datapath cycle in any cycle of PARKED and the counters still at every point; with no resolver on the resolver domain only in the first cycle of PARKED; entry 4 to 138 cycles after the setup cycle of the PARK write (mean 21.6 over 248 four-axis rounds); every axis runs again after the wake, a sensorless one through FORCED | `make test` (top_park_sweep, top_park_sweep_async, top_park_event_first_cycle, top_park_random, top_park_random_lend, top_sl_park_sweep, top_sl_park_sweep_resolver) |
| a disable of a sensorless axis in any cycle of a sample interval (2,000 points), no resolver on | slot cleared, resolver domain off | slot VALID cleared within 3 cycles; the resolver domain off at most 31 cycles after ENABLE falls, when a job of the slot runs to its end, and after 0 to 1 cycles otherwise | `make test` (top_sl_park_disable) |
| iq step with a matched plant, deadbeat | within 2% in two samples | not met: over 20 rotor angles from 0 to 0.9375 electrical turn, iq steps of 0.1 to 0.2 per unit of either sign reach 4.09% of the step at worst, at the third or fourth sample, and 119 of 180 exceed 2%; every step is within 1.14% at the second sample and 1.19% from the fifth (see known issues) | `make test` (top_deadbeat_step_angle, top_deadbeat_step) |
| dq currents and voltages against double precision, 10,000 random deadbeat jobs with random filter shares (4,305 on the voltage circle, 1,650 with a cross-coupling voltage at or above the DC link) | within 2 LSB | largest error id 0.51, iq 0.51, vd 1.03, vq 1.20, v_alpha 0.89, v_beta 1.13 LSB, the worse of the two simulators | `make test` (dp_deadbeat) |
| the same, 10,000 random PI jobs | within 2 LSB | largest error 1.16 LSB (v_alpha) | `make test` (dp) |
| the same, 10,000 random hysteresis-reference jobs | within 2 LSB | largest error id 0.50, iq 0.50, measured vd 0.71, vq 0.90, hold voltage v_alpha 0.83, v_beta 0.85 LSB, the worse of the two simulators | `make test` (dp_hyst_ref) |
| deadbeat program, job issue to voltage out and enable per job | 100 and 110 cycles (planning budgets) | 108 and 118 cycles, past the budgets and within the latency and enable targets above | `make test` (dp_deadbeat) |
| preparation program | chunks of at most 16 cycles | 8 chunks of 16 cycles | `make test` (dp_prepare) |
| comparator-filter output over threshold to all gates of the axis safe (all-off) | at most 10 cycles | 2 cycles, proved from every state | `make formal` (formal-prot-gates) |
| the same while the axis runs hysteresis | at most 10 cycles | 2 cycles | `make test` (top_hyst_trip) |
| driver-fault pin to all gates of the axis safe | | 4 cycles, two of them in the synchronizer | `make test` (top_corner_trip_commit, top_corner_trip_gated) |
| hysteresis current error | the specification's band plus loop-delay bound | 0.58 of the bound in the variable form, 0.71 in the limited form | `make test` (top_hyst_track_var, top_hyst_track_lim) |
| capture pre-trigger history | | 224 records before a fault trigger with 32 after, none missing or repeated | `make test` (top_cap_pretrigger) |
| a disable or park with a voltage reference in the modulator's reference stage (ENABLE low from each cycle v to v+9 after it under PI and deadbeat, outages of 2 to 9 cycles, park around v under PI and hysteresis) | gates all-off until the compares of a job issued after it have loaded | all-off in every case, no compares from before the outage, gates back within one carrier period of the first new job's load point; at unit level a stop 0 to 10 cycles after a valid and 80 random stops | `make test` (top_disable_ref, top_disable_ref_deadbeat, top_disable_short, top_disable_park, top_disable_park_hyst, pwm_stop_in_flight) |
| a disable of a job's axis while the job runs, PI, deadbeat and hysteresis reference, with and without the observer | no voltage reference and no observer entry from the job | none in any window from the issue to the entry, every other job's reference and entry as before | `make test` (dp_disable) |
| an illegal A and B transition 1 to 4 cycles after an index that passes its check | illegal flag kept, encoder cause latched | kept and latched; every status field in every cycle over 37 cases as the specification gives them | `make test` (angle_index_timing, top_index_illegal) |
| CORDIC sine and cosine | at least 24 correct bits | largest error 4.8 LSB of Q2.30 | `make test` (cordic) |
| resolver angle and speed against double precision, 10,000 random tracking updates with skips and set changes | within 2 LSB | largest error psi 0.020 and angle 0.020 LSB of 2^-16 turn, speed 0.306 LSB of 2^-32 turn per cycle, the worse of the two simulators, over four shards of 2,500 updates with seeds 1 to 4 | `make test` (rdc_track_random) |
| filter outputs of a mark to the angle unit holding the new angle, one resolver | 48 cycles (budget) | 37 cycles: the update 33 cycles after the samples, taken by the angle unit 4 cycles later | `make test` (rdc_queue, top_res_track) |
| the same for the last of four resolvers whose marks coincide | 200 cycles (budget) | 130 cycles (update after 126) | `make test` (rdc_queue, top_res_coincident) |
| resolver angle error with the testbench's resolver model, constant speed from standstill to 400 turns/s | within 0.1 degree | worst 0.0115 degree (at -400 turns/s), 0.0032 at standstill | `make test` (top_res_track) |
| the same at 10,000 turns/s^2, through the wrap at the highest speed | within 0.5 degree | worst 0.0170 degree | `make test` (top_res_track) |
| excitation set changed at 300 turns/s (20 to 10 to 20 kHz with the OSR) | no jump beyond the tracking target, no trip | worst 0.0086 degree, no fault, no trip | `make test` (top_res_set_change) |
| deadbeat iq step with a matched plant on a resolver axis | within 2% in two samples | 1.26% at most from the second sample (see known issues for other rotor angles) | `make test` (top_res_deadbeat_step) |
| open sine or cosine winding at resolver angle 0 and at another angle, lost excitation, stuck bit | trip within two excitation periods (40,000 cycles) with a count of one | 7,723 to 8,269 cycles for the windings and the excitation, 1,273 for the stuck bit, one trip each | `make test` (top_res_faults) |
| motor axis enabled on a resolver that is not valid | gates all-off until the angle is valid | all-off through 43 skipped slots, first job after VALID with its Park angle within 0.065 electrical degree | `make test` (top_res_rs1) |
| three motors, two on resolvers, one lender, deadbeat at 200 kHz staggered | 160 cycles, 25% datapath duty | 149 cycles on every motor axis, 18.15% | `make test` (top_res_load) |
| domains enabled while parked with resolvers | encoder, register and resolver domains and the lenders' filter domains only | GLB_STATUS 0x00010a0b: the lender's filter domain and the resolver domain enabled in every parked cycle, nothing else; all 13 counters equal to the testbench's count | `make test` (top_res_park) |
| observer states and entry against double precision, 10,000 random jobs per law with fresh starts, re-seeds and hold jobs | within 2 LSB | largest error of the entry's EMF 0.78 LSB (PI), 0.33 (deadbeat), 0.34 (hysteresis reference); i_hat and i_prev 0.05 LSB, the worse of the two simulators | `make test` (dp_obs_pi, dp_obs_deadbeat, dp_obs_hyst) |
| sensorless job over the same law's job with a sensor | at most 4 cycles (budget) | PI +28, deadbeat +35, hysteresis reference +29 cycles; +37, +44 and +40 with a re-seed (see known issues) | `make test` (dp_obs_length) |
| observer slot angle and speed against double precision, 10,000 random observer updates | within 2 LSB | angle 0.020, psi 0.020 LSB of 2^-16 turn, speed 0.310 LSB of 2^-32 turn per cycle | `make test` (rdc_obs_random) |
| observer entry to the angle unit holding the new angle, alone / arriving with four resolver samples | 48 / 200 cycles (budget), before the next sample event | 37 cycles (update after 33) / 161 cycles (update after 157), at least 1,694 cycles before the next sample event | `make test` (top_sl_budget) |
| electrical angle error at constant speed on the salient plant under load (Ld 0.3, Lq 0.45 per unit), both directions | 2 degrees at a back EMF of 0.2 per unit and above, 5 at the handover speed, speed within 1% | PI: worst 0.32 degree at 0.2 and 0.13 at 0.45 per unit, 1.02 at the handover speed (0.1 per unit), mean speed within 0.23%. Hysteresis (variable form, caught under PI), whose current ripple reaches the observer: worst 1.96 degrees at 0.2 and 0.91 at 0.45 per unit; at the handover speed 3.05 forward but 5.23 in reverse, and the mean speed within 0.18% from 0.2 per unit but 1.16% off at the handover speed in reverse, both not met (see known issues). Deadbeat: within 0.14 degree at 0.3 per unit (`top_sl_deadbeat_step`) | `make test` (top_sl_track, top_sl_track_hyst) |
| the same with R 20% high and Ld, Lq 10% low in the parameter set | within 5 degrees, no loss | worst 2.28 degrees (at the handover speed), 0.79 at 0.2 per unit; no loss | `make test` (top_sl_mismatch) |
| deadbeat iq step on a sensorless axis at a back EMF of 0.3 per unit, in the plant's frame | within 2% in two samples | 2.50% and 2.70% at the second and third samples, within 1.32% from the fourth (see known issues) | `make test` (top_sl_deadbeat_step) |
| PI step on a sensorless axis at a back EMF of 0.3 per unit | as with the encoder | within 0.0125 of the reference from the seventh sample, 0.0025 from the 35th | `make test` (top_sl_pi_step) |
| start from standstill under load through the handover | no trip, the angle in use moves at most the offset step plus its speed advance per sample, phase current peak within 120% of the start current | no trip, handover 198 samples after the enable, largest move beyond the speed advance 1.036 degrees against an offset step of 1.000 plus the tracking correction, peak 0.407 against 0.480 per unit | `make test` (top_sl_start) |
| catch of a rotor spinning at a back EMF of 0.5 per unit with zero references, both directions | handover within 200 samples, current below 0.1 per unit, no trip | handover after 15 samples in each direction; current up to 0.039 and 0.047 per unit from 50 samples after the handover (0.38 per unit before it, see known issues); no trip | `make test` (top_sl_catch) |
| run, stop and reverse through FORCED | no trip, one event per mode change | 4 mode changes, 4 events, 2 handovers, no trip | `make test` (top_sl_reverse) |
| blocked start and observer loss at speed | one position-sensor cause, no missed-deadline cause, restart after a re-arm | one cause each (latched causes 0x00800), 20 gate skips in LOST, FORCED after the re-arm | `make test` (top_sl_blocked, top_sl_loss) |
| law changes at speed and an OSR and a carrier-period change on a sensorless axis | slot stays valid, no trip | six law changes with the angle within 0.67 degree; after the OSR change 1.83 degrees at worst, after the period change 0.62; no VALID drop, no trip | `make test` (top_sl_law_change, top_sl_osr_period) |
| four sensorless axes of deadbeat at 200 kHz staggered | 160 cycles, 25% datapath enable | 141 cycles on every axis, 32.40% (see known issues); two sensorless axes, a resolver axis and its lender 141 cycles, 22.26% | `make test` (top_sl_load) |
| mode machine against its model over alignment, ramp, handover, return, reverse, loss and time-out | every sample event | 610 sample events, 11 mode changes, no mismatch | `make test` (top_sl_mode_model) |
| asynchronous sampling on a sensorless PI axis at a back EMF of 0.3 per unit, loop timer at half the sample interval and at the interval | angle within 2 degrees, speed within 1%, one observer step per sample, no trip | half: worst 0.385 degree, mean speed -0.18%, 50 slot updates over 50 sample events, 50 of 100 jobs observing; interval: 0.503 degree, -0.17%, 51 over 51; PI step within 0.0125 from the 8th and 12th sample; no trip, no missed deadline. At 1.5 intervals (not specified) 4.19 degrees with 20 re-seeds, no trip | `make test` (top_sl_async) |
| the same with a timer event 10 cycles before every second sample event, back EMF 0.45 per unit | angle within 2 degrees | 2.71 degrees (see known issues); no job with unknown sine and cosine | `make test` (top_sl_async_edge) |
| observer and re-seed flags of asynchronous jobs in the scheduler, timer at 0.5, 1 and 1.5 sample intervals, restarts, synchronous mode | every job as the rule gives | no mismatch against the testbench's model and the checker's assertions | `make test` (sched_obs_async) |
| clock at the slow corner | 2.5 ns | setup slack +31.6 ps (into a resolver slot's stale flag), layout estimate met with 48 ps to spare; 378,901 cells, 52,226 um2; the same +31.6 ps with the inner stages kept for the equivalence checker | `make synth`, `make pnr` (pnr-synth) |
| layout of the whole block, WC and BC corners at 2.5 ns | no negative slack, every net routed, no router DRC violation | a new run of the whole flow on this RTL, with no ECO: setup slack +154.0 ps (WC) and +619.2 ps (BC), hold slack +34.4 ps (WC) and +2.8 ps (BC); 547,332 nets, none unrouted, 0 DRC violations; 534,144 cells and 4 macros, cell area 64,249 um2, macros 1,404 um2, die 327.2 x 327.2 um, utilization 62.9% | `make pnr` |
| synthesized netlist in the closed loop | one top-level test passes | top_pi_step passes with the netlist driving the pins and its outputs equal to the RTL's in every cycle | `make pnr` (pnr-gate-test) |
| control outputs after a reset from an unknown state | known within the specification's bound (one edge) | gate_o, sd_clk_o, pready_o, pslverr_o, irq_o, res_exc_o and res_exc_en_o known from the first reset edge | `make pnr` (pnr-gate-reset) |
| equivalence of the synthesized and routed netlists with the RTL | proved | both proved equivalent (macros compared at their pins) | `make pnr` (pnr-equiv-synth, pnr-equiv-route) |
| line and branch coverage of the RTL over every test on Verilator, and the test plan's cover points | 90%, every point hit | 99.3% of lines and 98.8% of branches with 71 exclusions; all 150 cover points hit | `make coverage-report` |
| mutants | every one caught or proved equivalent, at most two waived | 116 of 128 caught, 10 proved equivalent by eqy (M31, M36, M42, M54, M57, M60, M70, M95, M102, M105), 2 waived (M03, M69); the lines added by the sensorless feature (M83 to M114), by the repairs of the stopped axis clock, the latency and the index check (M115 to M124) and by the park entry and the observer on-times (M125 to M137) are drawn, and M86 and M100 left the table with their lines | `make mutants`, `make mutants-equiv` |
| continuous integration on a clean clone | about half an hour | 55.9 minutes (3,351 s) with an empty home directory on this 8-core machine, with the layout run beside it for its first 20 minutes: test list 56 minutes (436 runs passed, the 18 runs of the nine known failures listed), formal 6, lint 5, mutants 4 minutes beside it, coverage report 7 s; 440 passed, 1 failed. The failure was the mutant step, whose row M135 still quoted a line of the resolver service that the last RTL change had replaced; the row was re-pointed, and the mutant step on a clean clone of the tree as it stands then gave 128 passed, 0 failed; the whole run was not repeated on it (see known issues) | `bash .ci/run` |

## Known issues

Requirement figures missed:

- `bash .ci/run` took 55.9 minutes (3,351 s) on this 8-core machine with a layout run beside it for
  its first 20 minutes, against about half an hour. The run is bound by processor time. Two rounds of
  shortening (C++ optimization levels and design-only line coverage, then test programs without
  optimization, the simulator's run-time objects built once, `rdc_track_random` in four shards and
  mutants that stop at their first failing test) took the mutant step from 23 to 6 minutes, but the
  test list, about 130 top-level tests on both simulators, takes the rest: the top-level testbench
  alone took about 14 minutes to build for Verilator, and shortening the tests would drop checks or
  measured figures.
- Under the variable hysteresis law on a sensorless axis the observer misses both targets at the
  handover speed (back EMF 0.1 per unit) in reverse (`top_sl_track_hyst`): the mean tracked speed is
  off by 1.16% against 1%, and the angle reaches 5.23 degrees against 5 (3.05 forward). The current
  ripple of the switching reaches the observer, and single slot updates are off by up to 28%. The
  observer's on-times count only phases that have started, so the reverse catch no longer starts
  from the false EMF of compares left from before it. It hands over after 36 samples instead of 14,
  and one noisy update then brings a return to FORCED and a second handover just as the measuring
  window opens.
- With four sensorless axes of deadbeat at 200 kHz staggered a quarter period the datapath clock is
  enabled in 32.40% of the cycles, against the 25% target (`top_sl_load`); the latency stays at 141
  cycles. A sensorless job is 28 to 44 cycles longer than the same law's job with a sensor, against a
  budget of 4 (`dp_obs_length`): the observer needs 38 to 46 instructions (47 to 55 with a re-seed),
  and the PI, deadbeat and hysteresis-reference programs leave only 26, 16 and 19 idle issue slots
  before their report, so the rest follows the program. Two schedules were built (one segment per law
  scheduled forward and backward, then the re-seed as its own variant with slot-aware and randomized
  list scheduling); this is the better one. Meeting the budget needs fewer observer instructions or a
  second issue lane.
- The deadbeat iq step on a sensorless axis at a back EMF of 0.3 per unit reads 2.50% and 2.70% of the
  step at the second and third samples (limit 2%) and stays within 1.32% from the fourth
  (`top_sl_deadbeat_step`). The angle in use is within 0.14 degree at these jobs, so this is the
  switching ripple of the encoder axis's step below, not the observer.
- In asynchronous mode the Park pair of a job is requested at its job event with the latest vertex,
  while the slot takes the latest samples delivered before the issue. A sample event whose delivery
  falls between the two gives the job samples one interval newer than its Park pair (review finding
  E3). With a timer event 10 cycles before every second sample event at a back EMF of 0.45 per unit,
  49 of 100 jobs carry such a pair and the angle error reaches 2.71 degrees against 2
  (`top_sl_async_edge`). The window is the cycles from the job event to the issue, about 30 before
  each sample event. Taking only the samples delivered before the job event would change the
  asynchronous mode of every axis, so it is stated in the specification and left.

- The change from hysteresis to deadbeat holds the current over the changeover and settles within
  0.0024 of the reference from the third sample, but on the way it passes the reference by 0.0137,
  where `top_hyst_to_deadbeat` allows 2% of a 0.25 step (0.005). iq reads 0.1415, 0.1404, 0.2637,
  0.2524, 0.2484 and 0.2500 at the carrier points from the first deadbeat sample. The first deadbeat
  sample's sinc3 window spans the hysteresis switching before the change, and the measured voltage
  that the sample correction takes as the slope before it is counted from sample event to sample
  event, not up to the carrier point, so the corrected sample is 0.015 below the plant current. Two
  designs were built (the measured voltage held over the changeover, then the steady hold voltage
  with the sample correction); this is the better one.
- The deadbeat law misses the 2% step figure at most rotor angles. On a matched plant without dead
  time at standstill, `top_deadbeat_step_angle` steps iq by 0.1, 0.15, 0.189 and 0.2 per unit of
  either sign, and id and iq together to 0.1/-0.05, at 20 rotor angles from 0 to 0.9375 electrical
  turn. The worst iq step reaches 4.09% of the step (-0.189 from zero at 0.3125 turn, fourth
  sample), and the worst id and iq step 3.83%. 119 of 180 iq steps and 21 of 40 id and iq steps
  exceed 2%, always at the third or fourth sample, while every step is within 1.14% at the second
  sample and within 1.19% from the fifth. `top_deadbeat_step` (one angle) keeps an iq step of 0.15 within 1.23%
  but reads 2.83% and 2.78% at the third and fourth samples for its id and iq step, and after a
  change of the carrier period to 1250 a step of 0.2 is off by 2.98% (`top_deadbeat_osr_period`).
  The sinc3 window spans 1.5 carrier periods, so part of the switching ripple reaches the sample.
  That part changes with the duties and so with the rotor angle, and the share correction models
  only the mean slope change.

Tests that fail (they run in every `make test`, and `dv/known_failures.txt` waives only the named
check of each):

- `top_hyst_to_deadbeat`, `top_deadbeat_step`, `top_deadbeat_step_angle` and
  `top_deadbeat_osr_period`, on both simulators, as above.
- `dp_obs_length`, `top_sl_load`, `top_sl_deadbeat_step`, `top_sl_async_edge` and
  `top_sl_track_hyst`, on both simulators, as above.

Weaknesses found and left:

- A job's voltage reference and observer entry are withheld when its axis is disabled in a cycle
  from the issue to the cycle before the output, which keeps both outputs free of a path from the
  configuration. An entry whose axis is disabled only in the cycle of `obs.valid` itself still
  reaches the resolver unit. A job in flight across a trip and re-arm, or across a loss of the angle,
  still gives compares after the cause, which the specification's Gate enable rule counts as written
  after it.
- The modulator drops its results in flight on the edge that the power manager gives the axis clock
  after a disable or park. No assertion of the power manager states that this edge always comes.
- The layout's hold slack at the BC corner is +2.8 ps (`make pnr`), met but with little to spare.
- The park entry waits for the work in hand and has no bound in the specification. It took at most
  138 cycles from the PARK write's setup cycle over 472 four-axis rounds (`top_park_random`,
  `top_park_random_lend`). Job events of four axes that come faster than the CORDIC serves their
  pairs (about 45 cycles per event) would hold it off, as they held the entry before.
- A job of the resolver unit whose source stops runs to its end without an update. A disable of a
  sensorless axis during its observer job therefore keeps the resolver domain on for up to 31
  cycles (`top_sl_park_disable`), and a resolver turned off while parked keeps it on until its job
  ends, which the power manager's checker excuses.
- The hysteresis path's on-time counts, which the hysteresis-reference program reads, still count the
  switching state of a phase that has not started. While a trip holds the gates off, the running
  flag can stay high, so the observer's counts may include those cycles. Both were found by reading
  the design and not measured.
- After a park under hysteresis the first gate activity comes in the cycle after the load point of
  the first new compares; the top-level test checks only that it comes after the load point.
- The preparation bounds near cancellation (specification, Control datapath, Preparation program)
  for words 8 and 9 follow from the program's form and were not measured; `dp_prepare` checks the
  tighter bounds that hold away from cancellation, at its random sets.
- Under the variable hysteresis law the observer's angle meets its target with little margin (1.96
  degrees at a back EMF of 0.2 per unit against 2), and the worst case depends on how the switching
  falls against the samples: with 40 PI samples before the change of law instead of 10 the same
  point read 1.58 degrees. The limited form was not measured on a sensorless axis. In a probe on the sensorless tests'
  sampling (one sample per 2,000 cycles) it tracked at 0.2 and 0.45 per unit but lost the observer
  at the handover speed; a fair measurement needs the quarter-period sampling of
  `top_hyst_track_lim`.
- `dv/test_times.txt` has no entries for the tests added in the last two rounds, so a run of only those
  tests builds the top-level testbench for Verilator without optimization (`top_sl_track_hyst` then
  took 43 minutes); a full run builds it optimized.
- The scheduler's proofs have a limit of 4,800 seconds each and took up to 2,948 seconds at a load of
  about 35, while the formal step of `bash .ci/run` as a whole stops after 3,600 seconds.

- The observer's catch of a spinning rotor needs a VALID_COUNT of the slot that covers the
  convergence after a fresh start: with 8 updates a slot started on a rotor at -400 Hz electrical
  tracked a speed of the wrong sign, earned VALID and handed over half a turn off, then returned to
  FORCED five samples later. The tests use 24. Without MAG_MIN a barely turning rotor winds the
  tracking loop up.
- On the testbench's plant a decelerating sensorless axis loses its slot at 74 to 117 Hz electrical
  (a back EMF of 0.021 to 0.033 per unit), where the EMF estimate falls below the MAG_MIN of 0.03 per
  unit that the tests program. A probe outside the test list (16 runs on the simulator) found that
  the floor sets the loss: with both dead times at 0 the loss still came at 99 Hz on a speed ramp of
  1.8 Hz per sample. The observer's voltage is counted ahead of the dead-time stage and differs from
  the phase voltage by 0.0027 per unit along the current at a dead time of 4 cycles (0.0053 at 8),
  which moved the loss up by 5 and 18 Hz under a braking current and down by 5 and 12 Hz under a
  driving one. With a floor of 0.01 a dead time of 4 cycles raised the loss from 23 to 41 Hz and
  turned the estimated angle by up to 7 degrees. The observer's voltage has no dead-time
  compensation; the tests set LOW and HANDOVER above these speeds.
- In `top_sl_catch` the current is below 0.1 per unit from 50 samples after the handover. Before the
  handover, under the forced angle with zero references and speed feedforward from the forced speed,
  it reaches 0.38 per unit while the controller takes up the back EMF. The plan's target does not say
  from when it counts.
- A restart job of an asynchronous sensorless axis that finds no fresh samples runs without the
  observer, and the next observing job re-seeds the states from before the outage instead of
  starting afresh. The transient falls inside the forced alignment, but its size was not measured,
  and no top-level run produced the case (the scheduler's unit test does).
- Mutant M112 (the loss mark of the asynchronous re-seed cleared wrongly) is caught by one check of
  the scheduler's random test, so a change of its random sequence could let it survive.
- The four index guards that no test can reach (three in the resolver engine, one at the coefficient
  bank) are excluded from branch coverage with their reasons.
- The tracking of a resolver can wait behind observer entries, because the queue serves in arrival
  order: every update still comes within 218 cycles under the host's lending rules (six sources at
  most), but no longer within the 196 cycles that hold while no observer entry waits.
- The deadbeat iq step on a resolver axis depends on the rotor angle as on an encoder axis: in a
  probe at electrical angle 0.84 turn it reached 3.03% at the third sample. It is the switching
  ripple of the known issue above, not the resolver, whose frame error at the jobs was 0.009
  electrical degree.
- At most two axes lend, so at most four resolvers exist, and each is tied to the pair of its lender.
- Mutant M69 of the bank's lending is waived: only a change of the lending while the axis keeps
  running tells it apart, which the host refuses, but the bank's own ports allow it.

- A hysteresis-reference job whose reference is written in the last ten cycles before its deadline
  is on time, but its compares can miss the carrier point at which a changeover starts, and the hold
  of the job before is then applied (review finding L7, up to 0.022 per unit in id at speed 0.5).
  The specification states the condition; moving the write point of hysteresis jobs would change
  their overrun and latency rules.
- After a change from hysteresis to PI the integrators start from the hold voltage, so a current
  step in progress pauses and the PI law finishes it at its own rate (iq 0.233 of a 0.35 reference
  at the end of `top_hyst_to_pi`). The specification gives no settling time for it, so `top_hyst_to_pi`
  checks the first PI job against the hold voltage and `top_soak` prints the error after such a
  change without checking it.
- The hysteresis error bound takes (2/3 Vdc + E) / L as the largest current slope, which is about 18%
  above the largest slope of the plant's own equations at the test's operating point (4.72e-5
  against 5.57e-5 per unit per cycle). The bound covers the resistive and cross-coupling terms only
  for the currents of the tests. `top_hyst_track_lim` reaches 0.709 of it.
- The specification states no overshoot bound for the recovery from saturation under deadbeat;
  `top_deadbeat_vlimit_sat` uses a bound derived from the filter window.
- Across a change of MIN_PULSE a pulse is only guaranteed the smaller of the old and new values, and
  the guarantee assumes at most one settings change between two compare transfers.
- The event tag of a sine and cosine pair is two bits wide, the number of job events of the axis
  modulo 4, as the specification gives it (Angle, speed and CORDIC, Event angles and CORDIC
  requests). It serves only to drop the pairs of replaced events, so a pair is taken for a later event
  when four job events of its axis come while it is in flight. By reading of the specification's
  CORDIC figures, a pair is in flight for at most about 160 cycles after its request is presented,
  and an output pair can be presented one event late, so this needs job events less than about 55
  cycles apart. At that rate the datapath, which is busy for 56 to 118 cycles per control job,
  cannot serve even one axis. Its slots are refilled and counted as overruns, which trip the axis
  when CAUSE_OVERRUN is enabled. The limit is therefore kept, and no test reaches it.
  The tag does not reach the capture buffer, whose records are told apart by their 16-bit job count.
- The gate-conflict trip cause cannot be reached at the top level by construction, because the
  modulator forms both requests of a leg from one switching state (specification, Protection and
  gate stage, Trip causes). The `prot` unit test drives the requests itself and checks that the cause
  is latched on every axis.
- When a slot is skipped in the cycle in which a new event of its axis arrives, the scheduler counts
  the skip only. The specification's wording of a refill could be read to count a refill as well.
- A job that a host reset crosses reads the reset values of the active set from a cycle that the
  specification leaves open, so the job scoreboard does not score it and checks only that the next
  job of the axis is a restart.
- In the gate-level run the latency monitor, the job scoreboard, the cover points and the bound
  checkers observe the RTL that runs beside the netlist; the netlist is tied to it by comparing every
  output in every cycle.
- The equivalence proofs of the netlists match registers by name, let an undefined value of the RTL
  (the defaults of its case statements) take any value, and compare the four RAM macros at their
  pins. The mutant proofs hold from reset, not from any power-up state. M03 (a loop start beyond the
  array) is waived.
- Synthesis margins move by tens of picoseconds from one run to the next as the tool trades slack for
  area, so a change in one unit can move the worst path into another. This RTL meets the clock with
  7.5 ps on the resolver unit's vectoring CORDIC, the thinnest margin of the recent runs. Hold is
  repaired with a 30 ps margin, because routing took up to 17 ps of hold slack from the fast corner
  of a layout repaired to zero margin.
- The two simulators draw different streams from `$urandom` for the same seed, so the tests that
  use it print different figures on each (the outcomes agree).
- The scheduler's formal proofs took up to 1,922 seconds each on a machine at a load of 95 to 100,
  against a limit of 2,400 seconds each, so a more heavily loaded machine can time them out.
