Design review
=============

The architecture was reviewed before design work by reviewers who had only the requirements and the
plan. Each finding below gives the failing case, its severity, the change made and the test or run that
covers it. Findings R1 to R13 come from the first review, S1 to S6 from a second review of the plan, and
F1 from a formal proof. H1 to H3 come from a review of the registered host response, and L1 to L6 and L7
to L15 from two reviews of a bumpless change from hysteresis to a compare law, each made by a reviewer
who had only the requirements and the changed part of the specification. C1, D1, A1, O1, G1 and G2 are faults
found in testing. RS1 to RS5 come from a review of the resolver interface by one reviewer who had only
the requirements and the plan, and SL1 to SL8 from a review of the sensorless observer by one reviewer
who had only the requirements and the plan. E1 was found while the observer's tests were written,
and E2 and E3 while the tests of asynchronous sampling on a sensorless axis were written. E4 to E9 are
faults found at the block's ports after the observer was built, and while they were mended. A row whose test has not landed, or whose fix is not built, says so. Tests are named as in
``dv/tests.txt`` and run by ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - A 100 kHz carrier sampled at both vertices with a quarter-period stagger makes axes 0 and 2
       sample on the same cycle, and the second job waits about 215 cycles against the 160-cycle target.
     - high
     - The target load is a 200 kHz carrier sampled once per period, jobs 500 cycles apart. Coincident
       events remain legal and their latency is reported.
     - ``top_deadbeat_latency`` measures, from the sample and compare-write interfaces, the latency of every job with four deadbeat axes at 200 kHz staggered a quarter period, and the datapath enable; ``top_four_axis`` does the same under PI

   * - R2
     - A sinc3 window ending at the sample event gives a current 1.5 OSR modulator periods old, and a
       matched deadbeat step reads 0.70 at the second sample.
     - high
     - The sample event is placed a programmed delay after the carrier point, centring the window on
       the vertex, and the Park angle is the vertex angle.
     - ``pwm`` (event delay after each carrier point), ``sdm_*`` (forced decimation at the first sample after the event), ``angle`` (vertex angle extrapolated back by the delay), ``top_deadbeat_step`` (a matched deadbeat step within 2% in two samples) yet

   * - R3
     - A program that reads the CORDIC mid-job can receive another axis's sine and cosine.
     - high
     - Both pairs are computed at the job event and held in the slot; no program calls the CORDIC.
     - ``angle`` (both requests at the job event), ``cordic`` (results in arrival order), ``sched`` (a slot is ready only with both pairs), ``make formal`` (formal-cordic-queue)

   * - R4
     - On re-arm after a low-side short the gate stage passes a high-side request in the cycle the low
       side turns off.
     - high
     - The gate stage has its own dead-time guard per leg at every override boundary.
     - ``prot`` (override entry and release with the guard), ``make formal`` (formal-prot-gates, every dead time 0 to 255)

   * - R5
     - A setting change that breaks lock leaves samples unsettled, no job runs and stale compares
       drive the motor.
     - high
     - PERIOD changes only at a loop boundary, gates stay off until fresh compares load, repeated lock
       loss is a lock fault and a run of events without a job trips.
     - ``pwm`` (period change at a load point, gates off after lock loss until fresh compares), ``sched`` (missed run), ``sdm_relock_osr``, ``sdm_relock_period``, ``sdm_relock_div``, ``top_osr_period_change``, ``top_lock_break_commit``

   * - R6
     - Bits mapped to plus and minus one wrap the 25-bit sinc3 register at positive full scale.
     - medium
     - Bits enter as 1 and 0, and half of OSR cubed is subtracted after decimation.
     - ``sdm_full_scale`` (768 ones and zeros at OSR 256, compared with lfilter)

   * - R7
     - Deadbeat gains of 17 to 167 per unit on 16-bit currents, sine and cosine miss the 2 LSB target.
     - high
     - Exponents on parameters, a wide multiply on 32-bit operands, and a residual-angle correction in
       the CORDIC.
     - ``dp`` (10,000 random PI jobs within 2 LSB, wide multiply), ``dp_deadbeat`` (10,000 random deadbeat jobs with gains Ld/Ts and Lq/Ts from 17 to 170 within 2 LSB), ``dp_prepare`` (derived coefficients against double precision), ``cordic`` (at least 24 correct bits over the full circle)

   * - R8
     - A one-stage adder-limiter takes about 2.7 ns at the slow corner.
     - medium
     - Two stages, with the limits compared in parallel.
     - ``make synth`` (the adder-limiter stages of the datapath meet 2.5 ns at the slow corner)

   * - R9
     - A low side that must turn on for the short cannot meet 10 cycles with a long dead time.
     - medium
     - The trip bound is met by all high sides off; a low side turns on one dead time later.
     - ``prot`` (low-side short timing for low-side dead times 0, 3, 40 and 255), ``make formal`` (formal-prot-gates)

   * - R10
     - A change from hysteresis to PI preloads the integrators with a stale voltage.
     - medium
     - On-times are measured in hysteresis mode and turned into the applied voltage.
     - ``top_hyst_to_pi`` and ``top_hyst_to_deadbeat`` (the first PI or deadbeat voltage continues from the voltage applied under hysteresis, rebuilt from the gates), ``dp_hyst_ref`` (applied voltage from the on-times against the model)

   * - R11
     - Minimum-pulse suppression before dead time lets a too-short gate pulse through.
     - medium
     - Suppression tests the pulse as it appears at the gate.
     - ``pwm`` (minimum pulse tested at the gate, dead time included)

   * - R12
     - With immediate load in asynchronous mode a job close to a load point misses its deadline.
     - medium
     - With immediate load the deadline is the next sample event.
     - ``pwm`` (deadline under immediate load is the next sample event), ``sched``

   * - R13
     - A bit-serial scaling multiplier takes 48 cycles against a 10-cycle budget.
     - medium
     - A full 16x18 multiplier, one product per cycle.
     - ``pwm`` (reference stage within 10 cycles, full multiplier), ``make synth``

   * - S1
     - After the rotor stops at a mechanical limit the angle keeps being extrapolated at the last speed
       and is 90 degrees wrong after 36 ms (7 pole pairs, 60 rpm).
     - high
     - Extrapolation is limited to one count past the last edge, and the speed falls to zero after a
       programmed timeout.
     - ``angle`` (extrapolation limit and speed timeout after the rotor stops), ``top_angle_stop``

   * - S2
     - A core reset alone clears trip latches and the position while the host keeps the axis enabled,
       so the gates switch again with a wrong angle and no re-arm.
     - high
     - A core reset clears the axis enables and pending commits in the host, and protection leaves
       reset with a reset cause latched on every axis.
     - ``top_core_reset_trip``, ``top_reset_core_running``

   * - S3
     - A committed set that breaks lock stops all jobs, so a correcting commit, which waits for a job,
       never applies.
     - high
     - A commit applies without a job while the axis is disabled, tripped or issuing no jobs.
     - ``sched`` (apply without a job while disabled or tripped), ``top_lock_break_commit`` (out of lock)

   * - S4
     - The PI integrator winds up while the gates are off and applies full voltage at re-arm.
     - high
     - Jobs of an overridden axis hold the integrators; the first job after release initializes them.
     - ``dp`` (hold and init jobs), ``sched`` (hold and init flags), ``top_windup_hold``

   * - S5
     - Disable or park releases the low-side short of a tripped axis.
     - high
     - A latched trip and its safe state have priority over disable, park and gating until re-arm.
     - ``prot`` (trip priority over disable and park), ``make formal`` (formal-prot-gates), ``top_short_hold``

   * - S6
     - Timer-triggered sampling in asynchronous mode samples ripple and sets deadlines that cannot be met.
     - medium
     - Sampling stays at the carrier points; the timer triggers jobs on the latest samples, with the
       next tick as deadline.
     - ``pwm`` (asynchronous mode, samples at the carrier points), ``top_async_refresh``, ``top_async_vertex``
   * - F1
     - Found by the formal proof of the scheduler: with one late slot and two slots whose deadlines lie
       two long carrier periods ahead, ordering by the sign of the difference of two 18-bit deadlines is
       not an order, no slot wins and nothing is issued.
     - high
     - Slots are ordered by their signed slack (deadline minus time), which is a total order for every
       legal deadline.
     - ``make formal`` (formal-sched-pick), ``sched``

   * - C1
     - The six capture tests failed on Verilator and passed on the simulator: CAP_STATUS and window
       reads seemed to complete at once with data zero. The capture monitor sampled the bus at the
       falling edge, where the APB master also drove it with blocking assignments, so its sample
       depended on the order in which the simulator ran the two.
     - high
     - The APB master drives the bus with nonblocking assignments at the rising edge. The other
       monitors that sample the bus at the falling edge (job scoreboard, loop monitor) read it
       through the same master.
     - ``top_cap_park``, ``top_cap_pretrigger``, ``top_cap_read_race``, ``top_cap_reset_core``,
       ``top_cap_reset_host``, ``top_cap_sw_trigger`` on both simulators

   * - H1
     - A window read waiting behind a record write is dropped by a host reset, and a new window read
       starts in the first cycle after the reset while the capture buffer still answers the dropped
       read. Requested in its setup cycle, it would break the rule that no read is requested while
       the buffer is busy.
     - high
     - A window read is requested in the first cycle, from its decision cycle on, in which the buffer
       is free and neither reset is asserted. PREADY follows three cycles later, or four behind a
       record write.
     - ``host`` (new window reads one and two cycles after a read dropped by a host reset, and a held
       transfer over host resets of one and two cycles)

   * - H2
     - A core write set up outside a core reset and answered inside it completed with OKAY while the
       core, in reset, lost the write.
     - medium
     - A write takes effect at the end of its decision cycle, where every check is made. A core reset
       in the answer cycle then acts after the write, like any later reset.
     - ``host`` (write timing, core reset in the answer cycle), ``top_reset_core_mid``

   * - H3
     - A transfer taken after a host reset was stated to read reset values, but core words (counters,
       status, capture state) keep their values through a host reset.
     - low
     - Host registers read their reset values and core words the live state of their unit.
     - ``host`` (status and counter reads over a host reset), ``top_reset_host_mid``

   * - L1
     - With an event delay of 750 cycles in a 2000-cycle interval, a changeover that starts at the job
       event leaves the hysteresis vector on for the first 750 cycles of the interval that the
       prediction covers.
     - high
     - The modulator takes the law of the coming job in the cycle before each carrier point and starts
       the changeover at the end of the carrier-point cycle (in asynchronous mode at the job event). It
       returns the scheduler's ``apply_next`` of that cycle with the job event as ``job_apply``.
     - ``pwm`` (law-change section: SMP_BOTH with EVENT_DELAY 37, asynchronous mode, and the cycle
       model of ``job_apply`` and of PWM_CARRIER bit 23 in every cycle), ``sched`` (marked and
       unmarked events), ``top_hyst_to_deadbeat`` (EVENT_DELAY 1500 of 2000, fails on the sample
       filter, see the README)

   * - L2
     - After skipped events a set can be applied without a job between the job event and the pick, so
       the job runs as deadbeat with no changeover.
     - high
     - An apply without a job for a run of missed events is given only while the axis is armed by a
       marked event. Disable, trip and park still apply at once, so the law of a job changes after its
       carrier point only while the gates are off or held.
     - ``sched`` (random section with 30% of the events unmarked, and a model of the arming and of
       every apply with and without a job), ``formal-sched-safety``

   * - L3
     - With immediate load a changeover shorter than the dead time plus MIN_PULSE ends while a phase
       is held, and the pulse is cut below MIN_PULSE.
     - medium
     - The pulse rule stays in force after the changeover until the phase makes an edge that the rule
       did not delay, and a held phase takes no target.
     - ``pwm`` (every pulse that ends in or after a changeover, MIN_PULSE 40 to 90, with the counts of
       guarded cycles and late takes)

   * - L4
     - A minimum-pulse hold counted from the dead time of the last transfer lets a 20-cycle pulse
       through after a dead-time decrease.
     - low
     - The rule counts from the gate's own turn-on: a state ends only when its request is off or has
       been on for MIN_PULSE cycles, whatever dead time started it.
     - ``pwm`` (the same pulse check, with a model that counts the on-time of each request)

   * - L5
     - A held voltage fixed in the stationary frame misses the dq voltage of the prediction by about
       2 w Ts U, 3.8% of a 0.5 step at 1 kHz electrical.
     - medium
     - The hysteresis-reference program forms the hold voltage in the rotor frame from the job's own
       currents, the steady voltage R i - w Lq iq, R iq + w Ld id + w psi, and turns it by the output
       pair like a PI or deadbeat voltage. The same voltage is written to U. The measured voltage is no
       longer held, because during a step it is the step's voltage.
     - ``dp_hyst_ref`` (v_alpha and v_beta against the model over 10,000 jobs, 30% of them at speeds
       up to 1.2 per unit, worst 0.75 LSB; U through the deadbeat and PI jobs that read it next),
       ``top_hyst_to_deadbeat`` (fails on the sample filter, see the README)

   * - L6
     - The bumpless claim holds only for matching sample and load modes, and a late hysteresis
       reference ends the changeover instead of being used in it.
     - low
     - The guarantee is stated for SMP_ZERO with LOAD_ZERO, SMP_PERIOD with LOAD_PERIOD and SMP_BOTH
       with LOAD_BOTH with the job inside one interval. A hysteresis reference written before any
       reference of a compare law in the changeover is taken into it, and one written after such a
       reference ends it.
     - ``pwm`` (late takes with references up to 500 cycles late, changes back to hysteresis before
       the next event, and the on-time of each phase over every changeover interval of
       SMP_ZERO/LOAD_ZERO within dead time plus MIN_PULSE plus one cycle of its compare)

   * - L7
     - A hysteresis-reference job whose ``vref.valid`` comes in the last ten cycles before its deadline
       is on time, but its compares, which the changeover applies, miss the load point at p, so the
       hold of the job before is applied (0.022 per unit in i_d at speed 0.5).
     - medium
     - Not fixed. The guarantee names the condition that the last hysteresis-reference job's compares
       are ready before p. Moving the write point of hysteresis jobs to ``compares_ready`` changes the
       overrun and latency rules of every hysteresis job, which is left to a change of those rules.
     - none

   * - L8
     - A ``job_apply`` taken before an apply without a job (a trip) stays high on the job event after
       it and arms the axis for the next commit.
     - medium
     - The modulator clears the mark of every event in its delay line, and ``job_apply`` of the job
       event, in a cycle with ``cfg.apply`` high. The scheduler arms only while the set is ready.
     - ``pwm`` (applies without a job while a marked event is in flight, with ``job_apply`` checked at
       every job event), ``sched``

   * - L9
     - The changeover changes the current's slope at p, the centre of the first deadbeat sample's
       filter window, which offsets that sample by about 0.1 of the slope change per interval (0.025
       for a step slewing at 0.25 per interval).
     - medium
     - Not fixed. The effect is stated in the specification. Starting the changeover EVENT_DELAY
       cycles earlier removes the changeover's share, but the deadbeat step's own slope change then
       offsets the next sample by the same rule, as in every deadbeat step. The remedy for both is a
       filter term in the deadbeat prediction, a change of the law.
     - ``top_hyst_to_deadbeat`` (fails on this offset, see the README)

   * - L10
     - The hold voltage is not limited, so in field weakening at a low DC link the first deadbeat job
       predicts with 0.61 per unit where the compares give at most 0.4.
     - low
     - The hold is normalized, limited by the set's circle and turned as a PI voltage, U is the
       limited hold, and the limit flag is set when k < 1.
     - ``dp_hyst_ref`` (1,021 of the 10,000 jobs with the hold on the circle, and a directed hold on
       the circle followed by a deadbeat job that predicts with the limited U)

   * - L11
     - The pulse rule can delay a phase's first edge by up to the dead time plus MIN_PULSE, which
       moves the mean voltage by 0.017 V over a 2000-cycle interval with 12 and 40 cycles.
     - low
     - Not fixed. The bound is stated with the guarantee, because the rule keeps every gate pulse at
       least MIN_PULSE wide.
     - ``pwm`` (on-time of each phase over every changeover interval of SMP_ZERO/LOAD_ZERO within dead
       time plus MIN_PULSE plus one cycle of its compare)

   * - L12
     - A law change that also changes the sample mode, load mode or PRM_PERIOD loads the first
       compares one carrier point later than predicted.
     - low
     - The guarantee needs the same sample mode, load mode, async_enable and PRM_PERIOD in both sets.
     - none (a condition of the guarantee)

   * - L13
     - By the text of Integrator flags, the first PI job after an apply without a job carries no init.
     - low
     - The text names the change of the active law to PI among the causes of an init request, as the
       design already does.
     - ``sched`` (init requests in the model)

   * - L14
     - At the transfer that starts hysteresis a phase takes the switching state at once and cuts the
       last pulse of the compares to 18 cycles against MIN_PULSE 50.
     - low
     - The pulse rule of the changeover also applies from the transfer that starts hysteresis until an
       edge that it did not delay.
     - ``pwm`` (every pulse that starts under a compare law or a changeover, wherever it ends; 51
       pulses below MIN_PULSE on one seed without the fix)

   * - L15
     - The changeover was stated empty for any transfer into p + 1, although a late hysteresis
       transfer there is taken into it; a refilled armed slot was said to give its apply before the
       next job event; the hold was said to keep the currents of the change, which holds only at
       standstill.
     - low
     - The design starts the changeover unless compares of a compare law transfer into p + 1, and the
       text says so. The refill sentence is corrected. The Hysteresis reference section says that the
       hold keeps the currents of its job and that they move over the changeover by as much as their
       change alters the steady voltage, which the first deadbeat job predicts.
     - ``pwm`` (cycle model of PWM_CARRIER bit 23); text only for the rest

   * - D1
     - Deadbeat voltages lost their 2 LSB accuracy, by up to 3.1 LSB, when a cross-coupling voltage
       w Ld i_d or w Lq i_q reached the DC-link voltage (field weakening at a low DC link), because the
       cross-coupling coefficients were rounded to 18-bit mantissas.
     - high
     - The cross-coupling gains, the speed term of the resistive gains and the back-EMF factor are
       formed at 32 bits and applied in upper and lower parts.
     - ``dp_deadbeat`` (10,000 random jobs over the whole range, with their count in the former
       failing region), ``top_deadbeat_latency`` (latency and enable with the longer program)

   * - A1
     - The hysteresis law was checked against double precision over 2,602 random jobs, not the 10,000
       per law of the accuracy target.
     - medium
     - The test runs 10,000 random hysteresis-reference jobs.
     - ``dp_hyst_ref``

   * - O1
     - With a 16-cycle loop timer every job event refilled a slot in the cycle its deadline was
       reached, and the scheduler counted the refill but not the late overrun (126 refills, 0 late in
       2000 cycles). Its late term left out a slot triggered in that cycle, and the refill then
       replaced the deadline.
     - medium
     - A slot whose deadline is reached is counted late also in the cycle of a new job event, with
       one overrun pulse for the refill and the late count together.
     - ``sched`` (four events, each at the deadline of the one before), ``top_sys_overrun_coincident``

   * - G1
     - At the re-arm after a healed fault, ``gate_o`` showed the three high sides of the axis for one
       cycle, the cycle after ``trip.released``: the modulator cleared its running flag only in the
       cycle after the release, so a request of the compares from before the trip reached the gates
       for that cycle, shorter than MIN_PULSE. The fault was in release 1.0; ``top_encoder_fault_trip``
       shows the same pulse but did not check for it.
     - high
     - Every request is held low in the cycle of ``trip.released`` as well, so the gates stay all-off
       after a re-arm until the first compares written after it load.
     - ``top_res_faults`` (gates all-off from the re-arm to the first job on a valid resolver, for
       seven faults)

   * - G2
     - One AX_CTRL write that set ENABLE and cleared LEND of a lending axis was taken, because the
       rule against enabling a lender looked at the LEND that the write leaves. The filter domain
       stayed enabled through the change, so the axis ran on without a start strobe, its channels 2
       and 3 kept the filter state and settling count of the resolver pair, and its first samples
       could read settled over a wrong interval. Found while proving mutant M69 equivalent.
     - medium
     - A write with ENABLE set is refused while LEND is set in its setup cycle, so an axis that lends
       is stopped before it is enabled and its filters restart from a start strobe.
     - ``host`` (the write refused, then taken as two writes)

   * - RS1
     - A motor axis on a resolver is enabled while the tracking loop still starts from angle 0 and
       speed 0. The current channels settle in three decimations and the first job switches the gates
       in a frame up to 180 degrees wrong, which can reverse the torque. A core reset alone does the
       same.
     - high
     - Tracking runs whenever the resolver is on, whatever the motor axis's enable. The angle-valid
       flag (settled, magnitude in window, tracking error below its threshold for VALID_COUNT
       updates) gates the scheduler, so the gates stay all-off until it is set. The tracking-error
       check is armed only once valid, and an acquisition time-out is a fault.
     - ``top_res_rs1`` (enable on an unsettled resolver, gates all-off until valid, first job in the
       right frame; a core reset alone in mid-run), ``sched`` (a slot skipped while the angle is not
       valid), ``rdc_acquire``

   * - RS2
     - At 10 kHz excitation, OSR 250, divider 20 and 400 turns/s, stamping the angle with the
       decimation mark lags by the group delay (2.7 degrees), and handing over the prediction for
       the next mark leads by half a period (7.2 degrees), against a 0.1 degree target. A change to
       5 kHz while running skips a mark, and a fixed-interval loop jumps 14.4 degrees and trips.
     - high
     - The stamp is the peak plus the programmed phase delay D, and the mark comes the group delay
       later. The loop predicts by the speed times the counted cycles since the last used stamp,
       hands over the corrected angle at the stamp, and skips unsettled samples without losing time.
       Period, OSR and D change together from one committed set at a positive peak, and an apply
       keeps the tracking state and VALID.
     - ``top_res_track`` (angle error at constant speed and under acceleration),
       ``top_res_set_change`` (set changed while running at speed), ``rdc_skip``, ``rdc_exc_*``

   * - RS3
     - Three resolver axes borrow the DC link of axis 3, which the host then disables: the held
       sample stays settled, its channel is gated, and the borrowers switch with a frozen DC link and
       no over-voltage trip.
     - high
     - Borrowing was removed from the plan before design: every running axis keeps its own DC link.
     - nothing to test: no path from one axis's DC-link channel to another axis's job exists

   * - RS4
     - With two-phase sensing, phase c shorted to the chassis carries the fault current through leg c
       alone; -(a + b) stays below threshold and no comparator trips.
     - high
     - Two-phase sensing was removed from the plan before design. A resolver takes a channel pair of
       an axis that drives no motor and is held disabled while it lends.
     - ``host`` and ``top_res_refusals`` (enabling a lending axis and every other lending refusal)

   * - RS5
     - The sine winding opens with the rotor at resolver angle 0. A healthy resolver also reads sine 0
       there, so the magnitude, the tracking error and the bit stream look normal, nothing is
       flagged, and the motor stalls uncontrolled on a move.
     - high
     - The specification requires a front-end bias that puts an open winding outside the normal
       range. Per channel, a rail check of the raw value and a DC-level check (mean of a positive and
       the following negative peak sample) decide within one excitation period.
     - ``top_res_faults`` (open sine and open cosine winding at angle 0 and at another angle, lost
       excitation, stuck bit, each tripping within two excitation periods), ``rdc_checks``

   * - SL1
     - Salient plant (Ld 0.3, Lq 0.45, flux 0.9 per unit), id 0, iq 0.6, steady speed. A saliency
       term of the wrong sign for the quarter turn J of the EMF and the rotation keeps the model
       current on the measurement while e_hat settles on e - 2 w (Ld - Lq) J i: an angle error of 11
       degrees at every speed, which a model written from the same equation shares.
     - high
     - J is the positive quarter turn and the model is v = R i + Ld di/dt - w (Ld - Lq) J i + e. The
       angle targets are measured on a salient plant under load.
     - ``dp_obs_pi``, ``dp_obs_deadbeat``, ``dp_obs_hyst`` (the observer against a double-precision model of this equation, 10,000 jobs each), ``top_sl_track`` and ``top_sl_mismatch`` (angle error on the salient plant under load)
   * - SL2
     - An axis runs in OBSERVER at 0.6 per unit and is parked, and the rotor coasts to rest. A gated
       slot keeps VALID, its speed and an old stamp, so the first vertex after park hands over at once
       with an arbitrary angle. An ordinary stop in FORCED takes the EMF below a resolver-style
       magnitude window, and a catch at rest exceeds the acquisition limit: both latched faults.
     - high
     - The angle unit's mode machine owns the observer slot and restarts it whenever the observer
       starts afresh (enable, re-arm, park, core reset, LOST), so a handover needs validity earned
       since then. For an observer slot the magnitude window and the acquisition limit only withhold
       VALID. The only sensorless faults are the start time-out and the entry into LOST.
     - ``angle_sl_rearm``, ``angle_sl_lost`` and ``angle_sl_random`` (slot restarts at every fresh start), ``rdc_obs_checks`` (magnitude, acquisition, tracking and speed checks only restart the slot, no fault), ``rdc_obs_run``, ``top_sl_park`` (park, a trip while parked and the restart in FORCED), ``top_sl_catch``
   * - SL3
     - Axis 2 enters LOST at 0.4 per unit. Its events keep coming without a job, so the
       missed-deadline cause latches too, possibly with all-axes scope, and stays latched at the
       first re-arm because no job has run. A resolver axis waiting for VALID meets the same trip.
     - high
     - Events skipped by the angle-valid gate are gate skips, counted apart, and add nothing to the
       run of events without an issued job. One loss raises one cause. The gates of an axis whose
       angle falls invalid go all-off until fresh compares load.
     - ``sched`` (gate skips outside the run, no pulse, no missed cause), ``pwm`` (gates all-off while the angle is not valid), ``top_sl_rs1_wait`` and ``top_res_rs1`` (a resolver axis waiting for VALID with the missed cause enabled does not trip), ``top_sl_blocked`` and ``top_sl_loss`` (one position-sensor cause, no missed cause)
   * - SL4
     - Deadbeat reference step at job k. Comparing the new sample with the previous estimate while
       predicting with the voltage of the interval just ended makes the innovation equal the step two
       jobs later where a matched observer sees zero: an id step of 0.5 per unit at a back EMF of 0.3
       moved psi_e by 35 degrees. The voltage, measured between sample events, also straddled the
       compare load at the vertex.
     - high
     - Each job predicts the current at its sample from the states of the previous sample and the
       voltage between the two samples' window centres, then corrects with the measured current. The
       modulator measures the observer's on-times between those centres.
     - ``dp_obs_pi``, ``dp_obs_deadbeat``, ``dp_obs_hyst`` (prediction from the interval's voltage), ``pwm`` (observer on-times between carrier points against an independent count, every sample mode, event delays shorter and longer than the interval), ``top_sl_deadbeat_step`` (a known failure at 2.50% and 2.70% of the step, the switching ripple of the deadbeat law)
   * - SL5
     - Step at sample 0 under deadbeat with a window of 400 cycles: the sinc3 output straddles the
       slope change at the vertex and reads the current off by about 0.2 window lengths times the
       slope change, so the prediction overshoots and the step misses 2%.
     - medium
     - The observer takes the sample corrected by the filter share, as the deadbeat law does. The 2%
       target stands on sensorless axes.
     - ``dp_obs_pi`` and ``dp_obs_deadbeat`` (the corrected sample in the observer), ``top_sl_deadbeat_step`` (a known failure: 2.50% and 2.70% at the second and third samples, the deadbeat law's switching ripple, with the angle in use within 0.14 degree)
   * - SL6
     - 20 kHz carrier sampled once, 955 Hz electrical: w T is 0.3 and an Euler turn I + w T J grows
       e_hat by 4.4% per sample, and with gains placed for double poles at 0.9 the error poles reach
       1.04 and the observer diverges.
     - medium
     - e_hat turns by w T with sine and cosine from a series accurate to 2^-16 for \|w T\| up to 0.7
       rad.
     - ``dp_obs_pi``, ``dp_obs_deadbeat``, ``dp_obs_hyst`` (turns up to 0.61 rad against the model), ``top_sl_track``
   * - SL7
     - Only the handover test was stated in magnitude. At negative speed a literal signed test drops
       OBSERVER to FORCED at every vertex, never enters LOST, and a blocked reverse start never times
       out.
     - medium
     - Every speed test of the mode machine compares magnitudes.
     - ``angle_sl_low`` and ``angle_sl_random`` (every speed test in both directions), ``top_sl_reverse``, ``top_sl_blocked``
   * - SL8
     - After three unsettled decimations (an OSR or period change) e_hat lags by w times the elapsed
       time but is handed over with a fresh stamp: a 5 degree step in the tracking error at w T of
       0.03.
     - low
     - A job after skipped or refilled events re-seeds e_hat at its magnitude along the angle in use,
       turned a quarter turn by the sign of w_obs.
     - ``sched`` (re-seed after skipped and refilled events), ``dp_obs_*`` (re-seed jobs against the model), ``top_sl_osr_period``

   * - E1
     - A verifier working a constant speed through the observer equations: after the correction e_hat
       is the mean EMF of the interval that follows the sample, because the prediction holds the EMF
       constant over an interval, but its entry was stamped at the window centre, so the tracked
       angle led the rotor by w T / 2 (0.41 degree at 458 Hz electrical and 5 us, 8.6 degrees at w T of
       0.3).
     - medium
     - The entry carries e_hat turned back by half the interval's turn to first order, within
       (w T / 2)^3 / 3 rad of the exact turn; the state keeps the unturned value.
     - ``dp_obs_pi``, ``dp_obs_deadbeat``, ``dp_obs_hyst`` (the entry against the model's e_hat turned
       back), ``top_sl_track`` (mean angle error printed)
   * - E2
     - A loop timer event of an asynchronous axis before its first sample event after a reset asks for
       the Park pair at a vertex that was never formed. The angle unit's angles in hand had no reset,
       so the job carried unknown sine and cosine values, which reached the compares and the gates in
       simulation.
     - high
     - A core reset sets the vertex and output angles and the output tag of every axis to zero.
     - ``top_sl_async_edge`` (no job with unknown pairs, checked from the first job after the enable)
   * - E3
     - In asynchronous mode the Park pair is requested at the job event with the latest vertex, while
       the slot takes the latest samples delivered before the issue. A sample event whose delivery
       falls between the two gives the job samples one interval newer than its Park pair: with a
       timer event 10 cycles before every second sample event, 49 of 100 jobs, and an angle error of
       2.71 degrees at a back EMF of 0.45 per unit against 2.
     - medium
     - Not fixed. The specification states the window and its error (Sensorless observer, Scheduler),
       and the README lists it. Taking only samples delivered before the job event would change the
       asynchronous mode of every axis.
     - ``top_sl_async_edge`` (fails, listed as a known failure)
   * - E4
     - A disable or park while a job's compares are in the modulator's reference stage: the stage runs
       on the axis clock, which stops while the axis is disabled or parked, so it held the result and
       released it when the clock returned. The shadow took compares computed before the disable and
       the gates switched about 2,800 cycles after the re-enable, before any job issued after it had
       loaded.
     - high
     - The axis clock takes one edge with the stop cause present, and the stage drops every result in
       flight there. The modulator's on-time counts for the observer restart on the same edge.
     - ``pwm_stop_in_flight``, ``top_disable_ref``, ``top_disable_ref_deadbeat``, ``top_disable_short``,
       ``top_disable_park``, ``top_disable_park_hyst``
   * - E5
     - A disable nine cycles after ``vref.valid`` fired the bound checker's reference-latency
       assertion, whose attempt was disabled only while ``en_axis`` was low. Verilator fired it and the
       simulator did not: the disable condition rose and fell while the axis clock was stopped, which
       aborts the attempt asynchronously under the language's rules, and Verilator samples it only at
       clock edges.
     - medium
     - The assertion follows each valid through the stage and excuses a result with a stop cause in
       its window; a second one states that nothing is left in flight when the clock stops.
     - ``top_disable_ref`` (a disable at v+9), ``pwm_stop_in_flight``
   * - E6
     - A disable and re-enable shorter than a job: the datapath clock runs to the job's ``done``, so
       its ``vref.valid`` reached the re-enabled modulator, and a sensorless job's observer entry
       reached the restarted observer slot as its first update.
     - high
     - A job whose axis is disabled in any cycle from its issue gives no ``vref.valid`` and no observer
       entry; its state, STATUS words and record are still written.
     - ``dp_disable``
   * - E7
     - Four deadbeat axes at 200 kHz staggered a quarter period, sample event on a modulator tick: 161
       cycles from the last filter output to the compares against 160, because the CORDIC and the
       datapath each waited a cycle for their clocks to start.
     - medium
     - Both clocks are woken a cycle ahead of their work, angles are issued in their event's cycle
       and an idle CORDIC takes a request into its core at once (156 cycles at worst).
     - ``top_latency_sweep``, ``pm``, ``sched``, ``cordic``
   * - E8
     - The index check completes three cycles after the capture and cleared the illegal flag on a
       pass whatever was raised in between: A and B changing together one to three cycles after Z
       lost the encoder fault.
     - high
     - A pass clears only the transitions up to its own index, and the specification gives the
       check's cycles.
     - ``angle_index_timing``, ``top_index_illegal``
   * - E9
     - A job picked in the cycle in which ``angle.valid`` rose lost its restart flag, because the
       issue cleared the request that the job did not yet carry.
     - medium
     - An init or restart request raised in the pick cycle goes with the picked job.
     - ``sched`` (a short loss of the angle)
