# Siderite-FOC

Siderite-FOC closes the current loops of four permanent-magnet motors. Each axis has four sigma-delta
channels (three phase currents and the DC-link voltage), an encoder and Hall interface, a
center-aligned modulator with dead time and six gate outputs. The control arithmetic of all four axes
runs on one shared, microcoded datapath, scheduled per sample by deadline, and a registered trip path
overrides every gate without passing through a gated clock. The block is written in SystemVerilog for
400 MHz on ASAP7.

```
 sd_data_i[15:0] --> sid_sdm_bank --samples--> sid_sched --job--> sid_dp --v alpha/beta--> sid_pwm x4
 sd_clk_o[15:0]  <--/   |   \                    ^   ^                                       |
                        |    \--comparator-----+ |   |                             gate requests
                        |        flags         | |   +--sin/cos-- sid_cordic                 |
                        |                      v |                    ^                       v
 drv_fault_ni[11:0] ----|-----------------> sid_prot (trip latches, gate stage) --> gate_o[23:0]
 enc/hall ----------------------------------> sid_angle --angles--------+
 APB4 <--> sid_host (registers, shadow sets, interrupts) --> irq_o[4:0]
           sid_pm (clock gates, park)
```

## Features

- Sixteen sigma-delta channels with one modulator clock divider (16 to 40), sinc3 data filters (OSR 16
  to 256, decimation locked to the carrier, unsettled marking after a lock loss) and sinc comparator
  filters (order 1 to 3, OSR 8 to 32) with high and low thresholds, stuck-bit and missing-clock
  detection.
- Microcoded datapath with two pipelined 18x18 multipliers, a wide multiply on 32-bit operands and a
  pipelined adder-limiter. The PI program covers channel scaling, Clarke, Park, PI with
  back-calculation, cross-coupling feedforward, DC-link normalization by a Newton-Raphson reciprocal,
  a circular voltage limit by a Newton-Raphson inverse square root, and inverse Park.
- Encoder decoding with glitch filter, index capture and count check, Hall decoding, speed by period
  on a shared sequential divider, electrical angle extrapolated to the sampling vertex (at most one
  count past the last edge), and a shared CORDIC with residual-angle correction.
- Earliest-deadline-first loop scheduler with overrun and missed-deadline detection and parameter-set
  commit applied atomically at the loop boundary, or at once while the axis runs no jobs.
- Four up-down carriers with phase offsets and a common restart, four sample modes and an
  asynchronous loop timer, min-max zero-sequence injection, double-buffered compares with four load
  modes, minimum-pulse suppression at the gate, dead-time compensation and per-edge dead time.
- Protection with latched trip causes, per-cause enable and scope, all-off or low-side-short safe
  state held through disable and park, and an ungated gate stage with its own dead-time guard.
- Power manager with one clock gate per domain, operand isolation, park state and enabled-cycle
  counters.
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
| `make formal` | SymbiYosys proofs of the scheduler, CORDIC queue, gate stage and power manager |
| `make coverage` | line and branch coverage of the RTL from the Verilator runs |
| `make synth` | synthesis of the whole block at the slow corner with a timing report in `build/synth` |

`bash .ci/run` installs the Python packages the tests import (NumPy, SciPy) and runs lint, elab,
mutants and test.

## Measured results

| quantity | target | measured | make target |
| --- | --- | --- | --- |
| last filter output to updated compares, four axes at 200 kHz staggered a quarter period | 160 cycles (stated for deadbeat) | 119 cycles under PI; deadbeat not built | `make test` (top_four_axis) |
| the same, one axis | | 127 cycles under PI | `make test` (top_pi_step) |
| datapath clock enable at that load | at most 25% (stated for deadbeat) | 19.0% under PI | `make test` (top_four_axis) |
| domains enabled while parked | encoder and register domains only | no gated domain counts while parked | `make test` (top_park_resume) |
| dq currents and voltages against a double-precision model, 10,000 random PI jobs (3,690 on the voltage circle) | within 2 LSB | largest error id 0.50, iq 0.50, vd 0.95, vq 0.85 LSB | `make test` (dp) |
| comparator-filter output over threshold to all gates of the axis safe (all-off) | at most 10 cycles | 2 cycles, proved from every state | `make formal` (formal-prot-gates) |
| driver-fault pin to all gates of the axis off | | 5 cycles, two of them in the synchronizer | `make test` (top_driver_fault_trip) |
| PI program, job issue to voltage out | (100-cycle budget for deadbeat) | 84 cycles | `make test` (dp) |
| CORDIC sine and cosine | at least 24 correct bits | largest error 4.6 LSB of Q2.30 | `make test` (cordic) |
| clock at the slow corner | 2.5 ns | worst setup slack +116 ps, 163,240 cells, 22,266 um2 | `make synth` |
| line and branch coverage of the RTL over every test on Verilator | 90% | 99.8% of lines, 99.1% of branches, 61 exclusions with reasons | `make coverage` |
| mutants | every one caught, at most two waived | 27 caught, 1 proved equivalent, 2 waived | `make mutants`, `make mutants-equiv` |

## Known issues

Features not built yet:

- The deadbeat and hysteresis-reference programs and the preparation program of the datapath, the
  hysteresis fast path (`sid_hyst`) and the capture buffer (`sid_cap`). A job under the deadbeat or
  hysteresis laws completes without a voltage, and the capture window answers PSLVERR. Review finding
  R10 has no test for that reason.
- `make pnr` (layout, equivalence of the routed netlist, the gate-level test from an unknown state)
  is not written.

Tests that fail (they run in every `make test` and are listed in `dv/known_failures.txt`):

- `top_deadbeat_latency`, on both simulators: the deadbeat program is not built, so no deadbeat
  latency is measured.

Weaknesses found and left:

- The surviving equivalent mutant M31 is proved with Yosys's equivalence passes (`equiv_make`,
  `equiv_struct`, `equiv_simple`, `equiv_induct`) rather than eqy, whose partitioned run did not
  finish within fifteen minutes on the datapath's normaliser. M36 (a slice truncated to the same bits)
  is waived because neither run finished on the host's register arrays within twenty minutes.
- The scheduler's bound checker still orders slots by the difference of two deadlines and skips pairs
  more than 2^17 cycles apart; the formal proof checks the slack order the RTL uses.
- A sine and cosine pair from an old event that arrives after its slot was refilled counts for the new
  event, because results carry no request tag.
- A late job is judged at the datapath's done, so the reference stage's 10 cycles are not counted.
- After a trip, disable or park the PI restart is bumpless from the voltage applied before the outage,
  so recovery runs at the integral rate (iq reached 0.09 of a 0.2 step 25 samples after a re-arm in
  top_driver_fault_trip).
- A core reset keeps the active parameter sets; no new commit is required before re-arming. The
  deadbeat law, whose coefficients the preparation program would derive, is not built.
- The minimum-pulse guarantee holds while PERIOD, the dead times and the minimum pulse are unchanged,
  and a restart while the carriers run can shorten one pulse.
- Synthesis margins move by tens of picoseconds from one run to the next as the tool trades slack for
  area; the datapath's worst paths are on its synchronous reset tree.
- The APB cover point for a wait state is never hit, because register accesses have none.
