=======================
Siderite-FOC test plan
=======================

Siderite-FOC is verified against the interface specification by unit testbenches, a top-level
testbench and formal proofs. The top-level testbench (``tb_top``) drives ``sid_foc_top`` through its
pins: an APB master with a protocol checker, a plant and four sigma-delta modulators per axis, an
encoder and Hall model, and a gate-driver model that checks dead time and shoot-through in every
cycle. A job scoreboard runs every control job through a reference model of the specification and
checks its record. The values of a job that a host reset crosses, and of the hold jobs after it, are
not scored, because the job reads the reset values of the active set from a cycle that the
specification leaves open. After every host or core reset, the first control job of each axis that
is not a hold job must be a restart, and the scoreboard fails the test otherwise. Every test of
``dv/tests.txt`` runs on the simulator and on Verilator, and a test that fails on one of them fails.

Each row below names a feature, corner case or invariant of the specification, the tests that
exercise it and check its outcome, and the cover point that shows the case happened in a run. A row
that only a proof shows names the ``make`` target of the proof and its property.

Cover points
============

A cover point is a labelled concurrent ``cover property`` in a testbench monitor or a bound checker.
The monitors of the plan are ``sid_cover_control`` and ``sid_cover_system`` in ``dv/bfm``, which are
instantiated in ``tb_top`` and watch the pins and the interface instances of the top level. Labels
have the form ``cover_<area>_<case>``, with the area tag of the row in lower case. Older points keep
their labels.

``make coverage-report`` reads the points from the Verilator coverage data of a ``COVERAGE=1 make
test`` run, known failures included (a failing run still writes its data, and the report marks such
a test beside the points it hits) and lists every point with its hit count and the tests that hit it. The report fails when
a point has no hit or was not built, when the plan names a point that no source declares, or when a
declared point is missing from the plan, in the same way as it fails for line or branch coverage
below 90%.

Some points use a count of their own. A law change is in the middle of a current step when the first
job under the new law is among the first 8 control jobs of its axis after a change of AX_REF. A count
is at the highest encoder rate when it came at most GLITCH + 2 cycles after the count before it (the
limit is one count per GLITCH + 1 cycles). A leg is at 0% (100%) when its low (high) side alone has
been requested for a whole carrier period of 2P cycles while the gates run under a compare law
without override, with both dead times and MIN_PULSE not zero.

Law changes
===========

.. list-table::
   :header-rows: 1
   :widths: 10 40 25 25

   * - Row
     - Feature or case
     - Tests
     - Cover point or proof
   * - LAW-1
     - PI to deadbeat in the middle of a PI step: the first deadbeat job follows the law from the
       last PI voltage and the step lands in two samples.
     - ``top_deadbeat_law_change``
     - ``cover_law_pi_to_deadbeat``
   * - LAW-2
     - Deadbeat to PI in the middle of a deadbeat step: the first PI job applies the last deadbeat
       voltage, and the loop settles within the PI step bound.
     - ``top_deadbeat_law_change``
     - ``cover_law_deadbeat_to_pi``
   * - LAW-3
     - PI to hysteresis in the middle of a step: the states take over at the load point of the
       first hysteresis reference, and the current stays within the hysteresis bound.
     - ``top_hyst_from_pi``
     - ``cover_law_pi_to_hyst``
   * - LAW-4
     - Hysteresis to PI in the middle of a step: the PI law starts from the voltage applied under
       hysteresis.
     - ``top_hyst_to_pi``
     - ``cover_law_hyst_to_pi``
   * - LAW-5
     - Deadbeat to hysteresis in the middle of a deadbeat step: the states take over at the load
       point of the first hysteresis reference, and the current stays within the hysteresis bound.
     - ``top_plan_deadbeat_to_hyst``
     - ``cover_law_deadbeat_to_hyst``
   * - LAW-6
     - Hysteresis to deadbeat in the middle of a step: the first deadbeat job predicts with the
       voltage applied under hysteresis, and iq stays within 2% of the band on the way.
     - ``top_hyst_to_deadbeat`` (fails its bumpless bound, a known failure; its run still shows the
       case)
     - ``cover_law_hyst_to_deadbeat``
   * - LAW-7
     - Deadbeat iq steps and id and iq steps on a matched plant at 20 rotor angles over the turn and
       steps of 0.1 to 0.2 per unit of either sign, every sample from the second within 2% of the step.
     - ``top_deadbeat_step_angle`` (fails at the third and fourth samples, a known failure)
     - no cover point; the test's own checks at each point

Duty limits and voltage circle
==============================

.. list-table::
   :header-rows: 1
   :widths: 10 40 25 25

   * - Row
     - Feature or case
     - Tests
     - Cover point or proof
   * - PWM-1
     - Leg a held at 0% and at 100% for a carrier period with dead time and minimum pulse set. On
       times match the compares of the reference stage and no pulse is shorter than MIN_PULSE.
     - ``top_plan_duty_every_leg``, ``top_duty_limits``, ``pwm``
     - ``cover_pwm_zero_leg_a``, ``cover_pwm_full_leg_a``
   * - PWM-2
     - Leg b, as PWM-1.
     - ``top_plan_duty_every_leg``, ``top_duty_limits``, ``pwm``
     - ``cover_pwm_zero_leg_b``, ``cover_pwm_full_leg_b``
   * - PWM-3
     - Leg c, as PWM-1.
     - ``top_plan_duty_every_leg``, ``top_duty_limits``, ``pwm``
     - ``cover_pwm_zero_leg_c``, ``cover_pwm_full_leg_c``
   * - SAT-1
     - PI on the voltage circle: the command is limited to the circle, the limit flag is set and
       back-calculation holds the integrators.
     - ``top_vlimit_sat``, ``dp``
     - ``cover_sat_pi``
   * - SAT-2
     - Deadbeat on the voltage circle: the limited voltage is applied and predicted with, and the
       current reaches the reference without overshoot.
     - ``top_deadbeat_vlimit_sat``, ``dp_deadbeat``
     - ``cover_sat_deadbeat``

Changes while running
=====================

.. list-table::
   :header-rows: 1
   :widths: 10 40 25 25

   * - Row
     - Feature or case
     - Tests
     - Cover point or proof
   * - CFG-1
     - OSR changed while the gates run: the channels settle again and the loop holds its reference.
     - ``top_osr_period_change``, ``top_deadbeat_osr_period``, ``sdm_relock_osr``
     - ``cover_cfg_osr_running``
   * - CFG-2
     - Carrier period changed by a commit while the gates run, at every operating point, with no
       dead-time violation and no pulse below the minimum.
     - ``top_osr_period_change``, ``top_pwm_change_period``, ``top_deadbeat_osr_period``
     - ``cover_cfg_period_running``
   * - CFG-3
     - Modulator clock divider changed while the gates run: at most one lock loss per change, no
       lock fault at a lock limit of 2, and the loop resumes on its reference.
     - ``top_plan_divider_running``, ``sdm_relock_div``
     - ``cover_cfg_divider_running``

Trips in corners
================

.. list-table::
   :header-rows: 1
   :widths: 10 40 25 25

   * - Row
     - Feature or case
     - Tests
     - Cover point or proof
   * - TCO-1
     - Trip while a commit is pending (during its preparation chunks) and in the cycles around its
       apply: the gates are safe within the bound and the committed set applies once.
     - ``top_corner_trip_commit``
     - ``cover_tco_trip_commit``
   * - TCO-2
     - Trip while the datapath clock is gated, on every axis at once, and while parked.
     - ``top_corner_trip_gated``
     - ``cover_tco_trip_gated``
   * - TCO-3
     - Trip while the axis runs hysteresis: every gate safe within the trip bound.
     - ``top_hyst_trip``
     - ``cover_tco_trip_hyst``

Angle sources
=============

.. list-table::
   :header-rows: 1
   :widths: 10 40 25 25

   * - Row
     - Feature or case
     - Tests
     - Cover point or proof
   * - ANG-1
     - Encoder wrap forward at the highest count rate, with the Park and output angles of every job
       checked against the rotor and no encoder error.
     - ``top_corner_encoder_speed``
     - ``cover_ang_wrap_forward``
   * - ANG-2
     - Encoder wrap backward at the highest count rate, as ANG-1, with a negative speed.
     - ``top_plan_encoder_reverse``
     - ``cover_ang_wrap_backward``
   * - ANG-3
     - Index captured at the highest count rate, forward and backward, one index per turn and the
       deviation within one count.
     - ``top_corner_encoder_speed``, ``top_plan_encoder_reverse``, ``angle``
     - ``cover_ang_index_forward``, ``cover_ang_index_backward``
   * - ANG-4
     - Hall sensors as the angle source of a running loop, with the encoder turned away.
     - ``top_corner_hall_loop``, ``angle``
     - ``cover_ang_hall_loop``
   * - ANG-5
     - Index check against illegal transitions, a second index, changes of INDEX_CHECK and
       ILLEGAL_CHECK and a restart in the cycles before the check completes: INDEX_POS, INDEX_DEV,
       INDEX_ERRORS, the flags and the encoder fault in every cycle, and an illegal transition after
       the index kept set by a passing check.
     - ``angle_index_timing``, ``top_index_illegal``
     - ``cover_ang_illegal_after_index``

Load and sample modes
=====================

.. list-table::
   :header-rows: 1
   :widths: 10 40 25 25

   * - Row
     - Feature or case
     - Tests
     - Cover point or proof
   * - MOD-1
     - Compares loaded at the zero vertex.
     - ``top_pi_step``, ``top_duty_limits``
     - ``cover_mod_load_zero``
   * - MOD-2
     - Compares loaded at the period vertex, one load point per carrier period.
     - ``top_plan_load_period``
     - ``cover_mod_load_period``
   * - MOD-3
     - Compares loaded at both vertices.
     - ``top_sync_refresh``
     - ``cover_mod_load_both``
   * - MOD-4
     - Compares loaded in the cycle after they are ready.
     - ``top_async_refresh``, ``top_async_vertex``
     - ``cover_mod_load_immediate``
   * - MOD-5
     - Sampling at the zero vertex.
     - ``top_pi_step``
     - ``cover_mod_sample_zero``
   * - MOD-6
     - Sampling at the period vertex, each event EVENT_DELAY after the load point of its vertex.
     - ``top_plan_load_period``
     - ``cover_mod_sample_period``
   * - MOD-7
     - Sampling at both vertices.
     - ``top_sync_refresh``
     - ``cover_mod_sample_both``
   * - MOD-8
     - Sampling four times per period (vertices and midpoints).
     - ``top_hyst_track_lim``
     - ``cover_mod_sample_quad``
   * - MOD-9
     - Jobs from the asynchronous loop timer, off the carrier points.
     - ``top_async_refresh``, ``top_async_vertex``
     - ``cover_mod_sample_timer``
   * - MOD-10
     - Four deadbeat axes at 200 kHz staggered a quarter period over event delays on and between
       modulator ticks, all four stagger orders and the divider and OSR pairs at the edges of their
       range: latency within 160 cycles and datapath duty within 25% at every configuration.
     - ``top_latency_sweep``
     - no cover point; the test's own checks at each configuration

Host interface and sigma-delta bank
===================================

.. list-table::
   :header-rows: 1
   :widths: 10 40 25 25

   * - Row
     - Feature or case
     - Tests
     - Cover point or proof
   * - HST-1
     - A capture window read waits with PREADY low and completes.
     - ``top_cap_read_race``, ``top_cap_sw_trigger``
     - ``cover_wait_state``
   * - HST-2
     - Back-to-back transfers with PSEL held high.
     - ``top_reg_back_to_back``
     - ``cover_back_to_back``
   * - HST-3
     - A transfer answered with PSLVERR.
     - ``top_reg_errors``
     - ``cover_error``
   * - SDM-1
     - Every channel of an axis settled at a forced decimation.
     - ``sdm_settle3``, ``sdm_events_meet``
     - ``c_locked_valid``
   * - SDM-2
     - Lock loss of an axis.
     - ``sdm_relock_osr``, ``sdm_relock_period``, ``sdm_relock_div``
     - ``c_lock_lost``
   * - SDM-3
     - A comparator over its high threshold.
     - ``sdm_thresholds``
     - ``c_over_high``

Protection
==========

Every trip cause of the specification (Protection and gate stage, Trip causes) latches from the
cycle after its live condition and holds until a re-arm finds its condition gone. The cover points
of these rows and of the hysteresis, scheduler, capture, park, reset and invariant rows below are
declared in ``dv/bfm/sid_cover_system.sv``, which watches the interfaces that the specification
names inside the top and the pins. The trip points watch PROT_LATCHED of every axis on
``cfg.prot_status``.

.. list-table::
   :header-rows: 1
   :widths: 10 40 25 25

   * - Row
     - Feature or case
     - Tests
     - Cover point or proof
   * - TRP-1
     - A phase comparator above its HIGH threshold (CAUSE_CMP_HIGH0 to 2) latches its cause and
       the high sides are off two cycles after the flag.
     - ``top_sys_trip_thresholds``, ``top_sys_hyst_holds``, ``top_overcurrent_trip``,
       ``top_hyst_trip``, ``prot``
     - ``cover_trp_phase_over``
   * - TRP-2
     - A phase comparator below its LOW threshold (CAUSE_CMP_LOW0 to 2) latches its cause.
     - ``top_sys_trip_thresholds``, ``prot``
     - ``cover_trp_phase_under``
   * - TRP-3
     - DC-link over-voltage, the channel 3 comparator above HIGH (CAUSE_CMP_HIGH3), latches its
       cause.
     - ``top_sys_trip_thresholds``, ``prot``
     - ``cover_trp_dc_over``
   * - TRP-4
     - DC-link under-voltage, the channel 3 comparator below LOW (CAUSE_CMP_LOW3), latches its
       cause.
     - ``top_sys_trip_thresholds``, ``prot``
     - ``cover_trp_dc_under``
   * - TRP-5
     - A driver-fault pin latches CAUSE_DRV_FAULT of its leg after the two-flop synchronizer.
     - ``top_sys_trip_sensors``, ``top_sys_cap_ring``, ``top_driver_fault_trip``, ``prot``
     - ``cover_trp_driver``
   * - TRP-6
     - An encoder or Hall fault latches CAUSE_ENCODER.
     - ``top_sys_trip_sensors``, ``top_encoder_fault_trip``, ``prot``
     - ``cover_trp_encoder``
   * - TRP-7
     - A stuck modulator bit stream latches CAUSE_STUCK.
     - ``top_sys_trip_sensors``, ``prot``
     - ``cover_trp_stuck``
   * - TRP-8
     - A missing returned modulator clock latches CAUSE_CLK_MISSING.
     - ``top_sys_trip_sensors``, ``prot``
     - ``cover_trp_clock_missing``
   * - TRP-9
     - A run of lock losses of LOCK_LIMIT latches CAUSE_LOCK.
     - ``top_sys_trip_sensors``, ``prot``
     - ``cover_trp_lock``
   * - TRP-10
     - A scheduler overrun pulse latches CAUSE_OVERRUN.
     - ``top_sys_trip_scheduler``, ``prot``
     - ``cover_trp_overrun``
   * - TRP-11
     - A missed-deadline pulse (a run of MISSED_LIMIT events without an issued job) latches
       CAUSE_MISSED.
     - ``top_sys_trip_scheduler``, ``prot``
     - ``cover_trp_missed``
   * - TRP-12
     - A gate request for both gates of a leg latches CAUSE_GATE_CONFLICT. The modulator never
       requests both gates of a leg, so the cause cannot be reached at the top by construction
       (specification, Trip causes). The unit testbench drives the requests itself.
     - ``prot``, which checks that the cause is latched on every axis
     - none at the top, where ``a_exclusive`` of ``sid_pwm_checker`` holds in every top-level test.
       ``make formal-prot-gates`` proves that no leg has both gates on at ``gate_o``
   * - TRP-13
     - The core reset latches CAUSE_RESET on every axis in the first cycle after it.
     - every top-level test, among them ``top_sys_reset_first_access``
     - ``cover_trp_reset``
   * - TRP-14
     - A cause whose PROT_SCOPE bit is set trips every axis, and the other axes stay tripped
       with no cause of their own until the first axis is re-armed.
     - ``top_sys_trip_sensors``, ``prot``
     - ``cover_trp_scope_all``
   * - TRP-15
     - A re-arm while the condition of a latched level cause is still present leaves the cause
       latched and the axis tripped.
     - ``top_sys_trip_thresholds``, ``top_sys_trip_sensors``
     - ``cover_trp_rearm_present``
   * - TRP-16
     - A re-arm after the condition is gone clears the cause, and the gates run again.
     - ``top_sys_trip_thresholds``, ``top_sys_trip_sensors``, ``top_sys_trip_scheduler``,
       ``top_driver_fault_trip``
     - ``cover_trp_rearm_gone``
   * - TRP-17
     - A trip of a switching axis with AX_CTRL.SAFE 0 turns every gate of the axis off.
     - ``top_sys_trip_thresholds``, ``top_sys_trip_sensors``, ``top_sys_trip_scheduler``,
       ``top_overcurrent_trip``
     - ``cover_trp_safe_all_off``
   * - TRP-18
     - A trip of a switching axis with AX_CTRL.SAFE 1 turns the high sides off and every low side
       on after its low-side dead time (low-side short), held while tripped.
     - ``top_sys_trip_thresholds``
     - ``cover_trp_safe_low_short``

Hysteresis limits
=================

.. list-table::
   :header-rows: 1
   :widths: 10 40 25 25

   * - Row
     - Feature or case
     - Tests
     - Cover point or proof
   * - HYS-1
     - Under the variable form (LAW_HYST_VAR) the minimum dwell holds back a change of the
       switching state (HELD counts with fewer than DWELL cycles since the last change).
     - ``top_sys_hyst_holds``, ``hyst_dwell``
     - ``cover_hys_var_dwell_hold``, ``make formal-hyst-limits``
   * - HYS-2
     - Under the variable form the rate limit holds back a change (HELD counts with no token
       left and the dwell passed).
     - ``top_sys_hyst_holds``, ``top_hyst_track_var``, ``hyst_rate``
     - ``cover_hys_var_rate_hold``, ``make formal-hyst-limits``
   * - HYS-3
     - Under the limited form (LAW_HYST_LIM) the dwell holds back a change at a sample event.
     - ``top_sys_hyst_holds``, ``hyst_dwell``
     - ``cover_hys_lim_dwell_hold``, ``make formal-hyst-limits``
   * - HYS-4
     - Under the limited form the rate limit holds back a change at a sample event.
     - ``top_sys_hyst_holds``, ``hyst_rate``
     - ``cover_hys_lim_rate_hold``, ``make formal-hyst-limits``

Scheduler faults and order
==========================

.. list-table::
   :header-rows: 1
   :widths: 10 40 25 25

   * - Row
     - Feature or case
     - Tests
     - Cover point or proof
   * - SCH-1
     - A job event that finds its slot still triggered is counted as a refill overrun.
     - ``top_sys_trip_scheduler``, ``top_sys_overrun_coincident``, ``sched``
     - ``cover_sch_overrun_refill``, ``make formal-sched-safety``
   * - SCH-2
     - A missed deadline: the time counter reaches the deadline of a triggered slot or of a job
       whose write point has not come, counted as a late overrun.
     - ``top_sys_trip_scheduler``, ``top_sys_overrun_coincident`` (a late overrun in the cycle of
       a refill), ``sched``
     - ``cover_sch_overrun_late``
   * - SCH-3
     - A run of MISSED_LIMIT events without an issued job pulses ``fault.missed``.
     - ``top_sys_trip_scheduler``, ``sched``
     - ``cover_sch_missed``
   * - SCH-4
     - Two or more axes have a complete slot in one cycle, and the earliest deadline goes first.
     - ``top_sys_cap_ring``, ``top_sys_cap_park``, ``sched``
     - ``cover_sch_ready_multiple``, ``make formal-sched-safety``
   * - SCH-5
     - Preparation chunks of a commit are issued in the gaps between control jobs.
     - ``top_sys_hyst_holds``, ``top_sys_trip_scheduler``, ``top_corner_trip_commit``, ``sched``
     - ``cover_sch_prepare_between``

Capture
=======

.. list-table::
   :header-rows: 1
   :widths: 10 40 25 25

   * - Row
     - Feature or case
     - Tests
     - Cover point or proof
   * - CAP-1
     - The software trigger (GLB_CMD.CAP_TRIGGER) moves a running ring to POST or FROZEN.
     - ``top_sys_cap_ring``, ``top_cap_sw_trigger``, ``cap``
     - ``cover_cap_trigger_software``, ``make formal-cap-safety``
   * - CAP-2
     - A trip of a selected axis triggers the ring while CAP_CTRL.FAULT_TRIGGER is set, and
       CAP_STATUS.FAULT is set.
     - ``top_sys_cap_ring``, ``top_cap_pretrigger``, ``cap``
     - ``cover_cap_trigger_fault``, ``make formal-cap-safety``
   * - CAP-3
     - The ring wraps from slot 255 to 0 and sets WRAPPED.
     - ``top_sys_cap_ring``, ``top_cap_pretrigger``, ``cap``
     - ``cover_cap_wrap``, ``make formal-cap-safety``
   * - CAP-4
     - POST_COUNT records after the trigger freeze the ring.
     - ``top_sys_cap_ring``, ``top_cap_pretrigger``, ``cap``
     - ``cover_cap_post_reached``, ``make formal-cap-safety``
   * - CAP-5
     - A window read requested in the cycle of a record waits one cycle behind the record
       write (answer on ``cap_bus`` three cycles after the request instead of two, PREADY high
       one cycle later than for a read without a record) and returns the slot as written.
     - ``top_sys_cap_ring``, ``top_cap_read_race``, ``cap``
     - ``cover_cap_read_behind_write``, ``make formal-cap-safety``
   * - CAP-6
     - A window read while parked is refused with PSLVERR and does not access the memory.
     - ``top_sys_cap_park``, ``top_sys_cap_ring_park``, ``top_cap_park``, ``cap``
     - ``cover_cap_read_parked``, ``make formal-cap-safety``

Park and resets
===============

.. list-table::
   :header-rows: 1
   :widths: 10 40 25 25

   * - Row
     - Feature or case
     - Tests
     - Cover point or proof
   * - PRK-1
     - Park is entered while the gates of an axis switch.
     - ``top_sys_cap_park``, ``top_sys_cap_ring_park``, ``top_park_resume``
     - ``cover_prk_entry_traffic``
   * - PRK-2
     - Park is left with the axes enabled and their gates run again.
     - ``top_sys_cap_park``, ``top_sys_cap_ring_park``, ``top_park_resume``
     - ``cover_prk_exit_traffic``
   * - PRK-3
     - A disable or park with a voltage reference in the modulator's reference stage, and a disable
       while the job runs in the datapath: no compares or observer entry from before the outage, the
       gates off until a job issued after it has loaded.
     - ``top_disable_ref``, ``top_disable_ref_deadbeat``, ``top_disable_short``, ``top_disable_park``,
       ``top_disable_park_hyst``, ``pwm_stop_in_flight``, ``dp_disable``
     - no cover point; the modulator's and the datapath's bound checkers state the drop
   * - PRK-4
     - A park written in any cycle around the sample and job events of one, or of four, axes under
       PI, deadbeat and hysteresis, synchronous and asynchronous: the entry waits for the angle
       unit, the CORDIC and the datapath, no CORDIC or datapath cycle in park, the counters still,
       an event in the first cycle of PARKED starts nothing, every axis runs again after the wake.
     - ``top_park_sweep``, ``top_park_sweep_async``, ``top_park_event_first_cycle``,
       ``top_park_random``, ``top_park_random_lend``, ``angle_park_events``, ``pm``
     - ``cover_prk_entry_held_angle``, ``cover_prk_entry_event``, ``make formal-pm-enables``,
       ``make formal-angle-park``
   * - PRK-5
     - A park written in any cycle around the observer entry of a sensorless axis, with and
       without a resolver on, and a resolver turned off just before the entry: the entry waits for
       the resolver unit's observer work (and its resolver work while no resolver is on), the
       observer slot clears at the first edge of PARKED, the resolver domain is off from the second
       cycle of PARKED when no resolver is on, and the axis restarts in FORCED after the wake. A
       disable of a sensorless axis clears its slot at one clock edge.
     - ``top_sl_park_sweep``, ``top_sl_park_sweep_resolver``, ``top_sl_park_disable``,
       ``top_sl_park``, ``rdc_obs_park``
     - ``cover_rdc_obs_stop``, ``cover_rdc_res_stop``, ``cover_rdc_obs_park_clear``
   * - RST-1
     - A core reset alone while the gates of an axis switch.
     - ``top_sys_reset_first_access``, ``top_reset_core_running``, ``top_reset_core_mid``,
       ``top_reset_core_short``
     - ``cover_rst_core_traffic``
   * - RST-2
     - A host reset alone while the gates of an axis switch.
     - ``top_sys_reset_first_access``, ``top_reset_host_running``, ``top_reset_host_mid``
     - ``cover_rst_host_traffic``
   * - RST-3
     - An APB transfer in the first cycle after a core reset ends: PROT_LATCHED reads the reset
       cause and an ARM write is taken.
     - ``top_sys_reset_first_access``
     - ``cover_rst_core_first_access``
   * - RST-4
     - An APB transfer in the first cycle after a host reset ends: a transfer held through the
       reset completes against the reset values, and a read whose setup is that cycle reads them.
     - ``top_sys_reset_first_access``
     - ``cover_rst_host_first_access``
   * - RST-5
     - Host and core resets in a control job and between jobs of two switching axes, and a core
       reset of a tripped axis that runs hold jobs, under the job scoreboard. Every job that no
       host reset crosses is scored, a job that one crosses is left unscored, and the first job
       without hold of each axis after every reset carries restart.
     - ``top_reset_host_mid``, ``top_reset_core_mid``, ``top_reset_core_short``,
       ``top_sys_reset_first_access``, ``top_core_reset_trip``
     - ``cover_rst_core_traffic``, ``cover_rst_host_traffic``
   * - RST-6
     - The APB requester is reset with the host in the first access cycle of a window read and
       leaves it, then sets up a read of another slot in the first or the second cycle after the
       reset while the capture buffer still answers the dropped read. The host ignores that answer,
       requests the new read once it has come, and returns the new slot.
     - ``top_sys_window_abandon``, ``host``
     - ``cover_rst_host_first_access``

Invariants
==========

.. list-table::
   :header-rows: 1
   :widths: 10 40 25 25

   * - Row
     - Feature or case
     - Tests
     - Cover point or proof
   * - INV-1
     - No leg has both gates on, and every off-to-on edge at ``gate_o`` follows the other gate's
       dead time. Checked by ``sid_prot_checker`` (``a_exclusive``, ``a_gap_high``,
       ``a_gap_low``) and the gate driver model in every top-level test. The cover points show
       an edge with the dead time exactly met on each side.
     - every top-level test that switches gates, among them ``top_sys_trip_thresholds``
     - ``cover_inv_dead_exact_high``, ``cover_inv_dead_exact_low``, ``make formal-prot-gates``
   * - INV-2
     - A trip reaches the safe state within the bound from any state: the high sides are off two
       cycles after a comparator flag and four after a driver-fault pin. Checked by
       ``sid_prot_checker`` (``a_comparator_bound``, ``a_trip_high_off``, ``a_trip_all_off``).
       The cover points show a flag under a compare law and under hysteresis, and a pin, each
       with a high side on.
     - ``top_sys_trip_thresholds``, ``top_sys_trip_sensors``, ``top_sys_hyst_holds``,
       ``top_hyst_trip``
     - ``cover_inv_trip_compare``, ``cover_inv_trip_hysteresis``, ``cover_inv_trip_pin``,
       ``make formal-prot-gates``
   * - INV-3
     - Every ready slot is issued exactly once, and its write point comes before its deadline.
       Checked by ``sid_sched_checker`` and the job scoreboard. The cover point shows a job of
       one axis that waited behind the jobs of two others and still met its deadline.
     - ``top_sys_cap_ring``, ``top_sys_cap_park``
     - ``cover_inv_job_contended``, ``make formal-sched-safety``, ``make formal-sched-progress``
   * - INV-4
     - A long random run of all four axes on a fixed seed (the ``seed`` plusarg): law changes in
       every direction at random instants, deadbeat and hysteresis targets also in the middle of a
       step, reference steps, commits of gains and the voltage limit, dead-time, carrier-period and
       OSR changes while running, driver-fault and threshold trips re-armed with the cause present
       and gone, park, a core reset and a host reset under host traffic, capture triggers with
       whole-ring reads, and reads of every status word. The monitors and bound checkers stay
       silent, every transfer ends within the wait bound of the host interface, every axis is
       running and back within its tolerance at three carrier points after each disturbance (PI
       40 samples and deadbeat 16 within 0.0125 per unit, hysteresis 16 samples within its error
       bound), the ring matches the records sent, and TRIP, APPLIED, PARKED, CAP_TRIGGERED,
       PROT_TRIPS, the job count and the interrupt lines follow the events applied. The current is
       not checked after a change from hysteresis to PI, whose integrators start from the voltage
       measured over the last interval and settle at the integral rate, which the specification
       leaves open; the run prints the error instead.
     - ``top_soak``
     - ``cover_prk_entry_traffic``, ``cover_rst_core_traffic``, ``cover_rst_host_traffic``

Resolver interface
==================

The resolver rows are checked by the ``sid_rdc`` unit testbench (``tb_rdc``), which plays the bank
and the host against the reference model of the resolver arithmetic, and by the top-level testbench,
whose resolver model turns ``res_exc_o`` through a reconstruction filter into sine and cosine
windings driven by the plant's rotor angle, each into a second-order modulator on a lending axis's
channel pins. The points are declared in ``sid_cover_resolver`` (``dv/bfm``), which ``tb_top`` and
``tb_rdc`` instantiate on the interface instances.

.. list-table::
   :header-rows: 1
   :widths: 10 40 25 25

   * - Row
     - Feature or case
     - Tests
     - Cover point or proof
   * - RES-1
     - Vectoring and tracking arithmetic against double precision, 10,000 random updates with skips,
       within 2 LSB of 2^-16 turn for the angle and 2^-32 turn per cycle for the speed.
     - ``rdc_track_random``
     - ``cover_res_update``, ``cover_res_skip``
   * - RES-2
     - Angle error with the resolver model at constant speed from standstill to 400 turns/s, and
       at 10,000 turns/s^2 with the angle wrapping at the highest speed.
     - ``top_res_track``
     - ``cover_res_wrap_fast``
   * - RES-3
     - Acquisition: VALID after the run of good updates, the acquisition time-out, and a motor axis
       enabled on a resolver that is not valid, whose gates stay all-off until the first job after
       VALID (review RS1), also after a core reset alone.
     - ``rdc_acquire``, ``top_res_rs1``
     - ``cover_res_valid_rise``, ``cover_res_enable_invalid``, ``cover_res_fault_acq``,
       ``cover_res_reset_running``
   * - RES-4
     - The excitation set changed while running at speed: applied at a positive peak, no angle jump
       beyond the tracking target and no trip (review RS2).
     - ``rdc_exc_apply``, ``top_res_set_change``
     - ``cover_res_apply_running``
   * - RES-5
     - Every check: magnitude low and high, rail, DC level, tracking error, speed, acquisition and
       channel fault, each restarting the acquisition, and the fault level to protection. Open sine
       and cosine windings at angle 0 and at another angle, lost excitation and a stuck bit trip the
       motor axis within two excitation periods with a count of one (review RS5), and the axis runs
       again only after a re-arm and reacquisition.
     - ``rdc_checks``, ``top_res_faults``
     - ``cover_res_fault_mag_low``, ``cover_res_fault_mag_high``, ``cover_res_fault_rail``,
       ``cover_res_fault_dc``, ``cover_res_fault_track``, ``cover_res_fault_speed``,
       ``cover_res_fault_channel``, ``cover_res_fault_level``, ``cover_res_trip_position``
   * - RES-6
     - Four resolvers on two lenders with coincident marks, served in order with the last update
       within its budget; every sample served exactly once.
     - ``rdc_queue``, ``top_res_coincident``
     - ``cover_res_coincident``, ``make formal-rdc-service``
   * - RES-7
     - Lent pairs in the bank: a settled decimation of a pair at a mark, a rail flag, and a channel
       fault of a pair (stuck bit, missing clock or lock fault) reaching the resolver.
     - ``sdm_lend_lock``, ``sdm_lend_faults``, ``sdm_lend_loss``
     - ``cover_res_bank_settled``, ``cover_res_bank_rail``, ``cover_res_bank_fault``
   * - RES-8
     - Park with resolvers: only the encoder, register and resolver domains and the lenders' filter
       domains enabled, the counters equal to the testbench's count; the excitation starts and stops
       with the first and last resolver.
     - ``top_res_park``, ``rdc_reset``
     - ``cover_res_park_lender``, ``cover_res_exc_start``, ``cover_res_exc_stop``
   * - RES-9
     - A DC-level fault holds the fault level until a negative-peak update whose DC check passes:
       one open winding biased inside the magnitude window gives one trip, and a re-arm in the half
       period after a positive-peak update, with the winding open or healed, does not release the
       axis.
     - ``top_res_dc_hold``
     - ``cover_res_fault_dc``, ``cover_res_trip_position``
   * - RES-10
     - A peak before a resolver turns on gives it no stamp and no mark, also when its stamp or only
       its mark falls after the turn-on; a peak in the turn-on cycle gives the first mark.
     - ``top_res_first_mark``
     - ``cover_res_on_running``

Sensorless axes in the system
=============================

These rows are checked at the top level with the plant turning at a fixed speed, so that its back
EMF is known, and the forced angle placed on the rotor once the forced speed has reached the
rotor's. The points are declared in ``sid_cover_sensorless`` (``dv/bfm``), which ``tb_top``
instantiates on the interface instances and the APB pins. A refusal point counts a write answered
with PSLVERR whose setup cycle breaks the named rule of the specification.

.. list-table::
   :header-rows: 1
   :widths: 10 40 25 25

   * - Row
     - Feature or case
     - Tests
     - Cover point or proof
   * - SLS-1
     - Modes: a sensorless axis leaves OFF for FORCED with alignment when it is enabled, hands over
       to the observer, returns to FORCED at low speed, and is lost by a start time-out or by a
       loss of the slot. Every change pulses SL_MODE once.
     - ``top_sl_mode_model``, ``top_sl_reverse``, ``top_sl_blocked``, ``top_sl_loss``,
       ``top_sl_park``
     - ``cover_sls_mode_forced``, ``cover_sls_mode_observer``, ``cover_sls_mode_lost``,
       ``cover_sls_off_forced``, ``cover_sls_handover``, ``cover_sls_observer_forced``,
       ``cover_sls_forced_lost``, ``cover_sls_observer_lost``, ``cover_sls_mode_event``,
       ``cover_sls_align``, ``cover_sls_align_end``, ``cover_sls_offset_step``,
       ``cover_sls_lost_timeout``, ``cover_sls_lost_loss``
   * - SLS-2
     - Leaving a mode from outside the sample events: a re-arm restarts FORCED with alignment from
       LOST, FORCED or OBSERVER; a disable, a park or a host reset turns the mode off.
     - ``top_sl_park``, ``top_sl_refusals``, ``top_sl_resets``, ``top_sl_blocked``
     - ``cover_sls_lost_forced``, ``cover_sls_rearm_restart``, ``cover_sls_lost_off``,
       ``cover_sls_forced_off``, ``cover_sls_observer_off``, ``cover_sls_mode_off_parked``
   * - SLS-3
     - A resolver axis waiting for VALID with MISSED_LIMIT set and the missed cause enabled does
       not trip: its skips are gate skips (SCHED word 38), not SCHED_SKIPPED, no SKIPPED interrupt,
       the gates all-off until the first job after VALID; when the angle falls while the gates run,
       they are all-off from the cycle after and wait for new compares (review SL3). A lost
       sensorless axis gives gate skips too.
     - ``top_sl_rs1_wait``, ``top_sl_park``
     - ``cover_sls_gate_skip_resolver``, ``cover_sls_gate_skip_lost``
   * - SLS-4
     - Law changes among PI, deadbeat and hysteresis at speed, an OSR change and a carrier period
       change while running sensorless (review SL8): the slot stays VALID, no trip, no change of
       mode, the angle error within its target after the re-seed.
     - ``top_sl_law_change``, ``top_sl_osr_period``
     - ``cover_sls_job_fresh``, ``cover_sls_job_reseed``, ``cover_sls_slot_valid``
   * - SLS-5
     - Load: four sensorless deadbeat axes at 200 kHz staggered a quarter period, and two
       sensorless axes beside a resolver axis and its lender, each within the latency target and
       the datapath enable duty.
     - ``top_sl_load``
     - ``cover_sls_slot_update``
   * - SLS-6
     - Budget of the observer's angle: from ``obs.valid`` to SL_OBS_ANGLE showing the slot's update
       within 48 cycles alone and 200 cycles with four resolver samples coincident, always before
       the axis's next sample event, with the entry's age from its carrier point.
     - ``top_sl_budget``
     - ``cover_res_coincident``, ``cover_sls_slot_update``
   * - SLS-7
     - Park with a sensorless axis: the resolver domain off once the slot is cleared, the mode off,
       the counters equal to the testbench's count, a trip while parked, and the restart in
       FORCED with alignment after the park and after the re-arm.
     - ``top_sl_park``
     - ``cover_sls_mode_off_parked``
   * - SLS-8
     - Every refusal of the sensorless registers: SENSORLESS changed while enabled, with
       RES_SOURCE, with LEND, and HANDOVER not above LOW; SENSORLESS taken with an asynchronous
       active set and with a pending asynchronous commit, and the commit of an asynchronous set on
       a sensorless axis taken; the masks, read-only and unmapped words of the new blocks; each
       reset alone in mid-run and an access in the first cycle after it.
     - ``top_sl_refusals``, ``top_sl_resets``
     - ``cover_sls_refuse_enable``, ``cover_sls_refuse_res_source``, ``cover_sls_refuse_lend``,
       ``cover_sls_take_async``, ``cover_sls_take_commit``, ``cover_sls_refuse_order``
   * - SLS-9
     - Asynchronous sampling on a sensorless PI axis at a back EMF of 0.3 per unit, started in
       FORCED and handed over, with PRM_TIMER at half the sample interval and at the interval:
       jobs on the loop timer, ``job.observe`` on fresh samples only, every sample observed once
       and one slot update per sample (UPDATES), no re-seed, the age of every job from the window
       centre of the samples it carries, the angle error within 2 degrees, the speed within 1%,
       the iq step settled as on the encoder axis, no trip and no missed-deadline cause. With
       PRM_TIMER at 1.5 intervals the re-seed follows every lost sample and the axis does not trip.
       A timer event 10 cycles before a sample event at a back EMF of 0.45 per unit: known pairs
       from the first job after the enable, and the angle error within 2 degrees.
     - ``top_sl_async``, ``top_sl_async_edge``
     - ``cover_sls_job_reseed``, ``cover_sls_slot_update``, ``cover_sls_slot_valid``
   * - SLS-10
     - Tracking under the variable hysteresis law at the handover speed and at back EMF 0.2 and 0.45
       per unit in both directions, against the angle and speed targets of PI.
     - ``top_sl_track_hyst``
     - no cover point; the test's own checks at each speed

Sensorless observer in its units and in the closed loop
=======================================================

The observer arithmetic is checked in the datapath's testbench against the double-precision model of
the specification's observer steps, the observer slots in ``tb_rdc`` against its model of the
tracking arithmetic and service, and the mode machine in ``tb_angle`` against a cycle model of the
sensorless source. The closed-loop rows run the top-level testbench on a salient plant (Ld 0.3, Lq
0.45, flux 0.9 per unit) under load, and measure the electrical angle error of each job's Park angle
against the rotor at the job's window centre.

.. list-table::
   :header-rows: 1
   :widths: 10 40 25 25

   * - Row
     - Feature or case
     - Tests
     - Cover point or proof
   * - SLU-1
     - Observer states and entry within 2 LSB of the model over 10,000 random jobs per law, with
       fresh starts, re-seeds, hold jobs and plain jobs that leave the states alone; the entry six
       cycles after ``done`` with its age; the job lengths with and without the observer.
     - ``dp_obs_pi``, ``dp_obs_deadbeat``, ``dp_obs_hyst``, ``dp_obs_length``
     - ``cover_sls_job_fresh``, ``cover_sls_job_reseed``
   * - SLU-2
     - Observer slots: entries alone and beside resolver samples, a full queue of eight, the
       replacement of a waiting entry, ``obs_run`` low dropping and clearing a slot, checks that only
       restart acquisition, 10,000 random observer updates within 2 LSB, the stale check at its
       boundary; the DC-level hold and the first mark of a resolver.
     - ``rdc_obs_alone``, ``rdc_obs_mixed``, ``rdc_obs_replace``, ``rdc_obs_run``,
       ``rdc_obs_checks``, ``rdc_obs_random``, ``rdc_stale_dt``, ``rdc_dc_hold``,
       ``rdc_first_mark``
     - ``make formal-rdc-service`` (service of eight sources), ``cover_sls_slot_update``,
       ``cover_rdc_obs_replaced``
   * - SLU-3
     - Mode machine: alignment and ramp with both signs of target, handover with its offset and
       step, return below the low speed in both directions, loss and start time-out with one
       position-sensor pulse each, re-arm, disable, park and core reset, events and status words.
     - ``angle_sl_align``, ``angle_sl_handover``, ``angle_sl_low``, ``angle_sl_lost``,
       ``angle_sl_rearm``, ``angle_sl_events``, ``angle_sl_random``, ``top_sl_mode_model``
     - ``cover_sls_handover``, ``cover_sls_observer_forced``, ``cover_sls_lost_timeout``,
       ``cover_sls_lost_loss``
   * - SLU-4
     - Gate skips outside the missed-deadline run, the observer fields of a job, observer on-times
       between carrier points against an independent count, gates all-off while the angle is not
       valid, the resolver domain enabled for sensorless axes.
     - ``sched``, ``pwm``, ``pm``
     - ``make formal-sched-safety`` (gate-skip properties), ``make formal-pm-enables``
   * - SLU-8
     - Asynchronous sampling on a sensorless axis in the scheduler. With the loop timer at half the
       sample interval every second job observes and each sample gives one observing job. At the
       interval every job observes, also on samples delivered while it waits for its pairs. At 1.5
       intervals every job observes and the jobs after two deliveries re-seed. A restart job
       without fresh samples runs without the observer and the next observing job re-seeds, and a
       restart job with fresh samples observes. In synchronous mode every job observes and a
       delivery outside a slot does not re-seed.
     - ``sched_obs_async``, ``sched``
     - ``cover_slu_job_stale``, ``cover_slu_job_lost``
   * - SLU-9
     - Host registers of a sensorless axis: SENSORLESS refused while enabled, with RES_SOURCE and
       with LEND, and taken with an asynchronous active set and with an asynchronous commit
       pending. The commit of an asynchronous set to a sensorless axis is taken with its re-arm and
       applied.
     - ``host``, ``host_seed11``
     - none, the rules are stated on the registers by ``sid_host_checker`` in every run
   * - SLU-5
     - Angle error at constant speed from the handover speed to a back EMF of 0.45 per unit in both
       directions, with matched parameters and with R 20% high and Ld, Lq 10% low; speed within 1%.
     - ``top_sl_track``, ``top_sl_mismatch``
     - ``cover_sls_slot_valid``
   * - SLU-6
     - Deadbeat and PI steps on a sensorless axis at a back EMF of 0.3 per unit in the plant's frame.
     - ``top_sl_deadbeat_step``, ``top_sl_pi_step``
     - ``cover_sls_mode_observer``
   * - SLU-7
     - Start from standstill under load through the handover, the catch of a spinning rotor in both
       directions with zero references, run, stop and reverse through FORCED, a blocked start and a
       loss at speed with one cause each and the restart after a re-arm.
     - ``top_sl_start``, ``top_sl_catch``, ``top_sl_reverse``, ``top_sl_blocked``, ``top_sl_loss``
     - ``cover_sls_handover``, ``cover_sls_lost_timeout``, ``cover_sls_lost_loss``,
       ``cover_sls_lost_forced``
