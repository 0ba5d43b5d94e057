Loop scheduler
==============

The loop scheduler (``sid_sched``) turns carrier events, filter samples and sine and cosine pairs into
jobs for the shared datapath. It holds one job slot per axis, issues the ready slot with the earliest
deadline, runs the preparation of committed parameter sets in the gaps, and decides when a committed
set is applied. It runs on the ungated clock ``clk_i`` and is reset by ``rst_ni``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - modport
     - use
   * - ``clk_i``
     - \-
     - clock, ungated
   * - ``rst_ni``
     - \-
     - core reset, synchronous, active low
   * - ``cfg``
     - ``sid_cfg_if.sched``
     - axis enables, references, active parameter sets, CFG words 40 to 47, commits; drives apply,
       STATUS words 32 to 39, ``evt_overrun`` and ``evt_skipped``
   * - ``pm``
     - ``sid_pm_if.sched``
     - datapath enable, park stop and parked state; drives ``dp_request``
   * - ``events``
     - ``sid_event_if.sched``
     - ``job_event``, ``deadline`` and ``compares_ready`` per axis
   * - ``sample``
     - ``sid_sample_if.sched``
     - filter samples with settled and fault flags
   * - ``angle``
     - ``sid_angle_if.sched``
     - sine and cosine results from the CORDIC, electrical speed
   * - ``job``
     - ``sid_job_if.sched``
     - issued job; ``busy`` and ``done`` from the datapath
   * - ``vref``
     - ``sid_vref_if.sched``
     - not used
   * - ``trip``
     - ``sid_trip_if.unit``
     - tripped, override and released per axis
   * - ``fault``
     - ``sid_fault_if.sched``
     - ``overrun`` and ``missed`` trip causes, one-cycle pulses

Job slots
---------

A slot is triggered by ``events.job_event[n]``. In the same cycle the scheduler stores the absolute
deadline, the free-running 18-bit time counter plus ``events.deadline[n]``. The slot then collects its
inputs:

* Samples. In synchronous mode (``PRM_MODE.async_enable`` of the active set is 0) the slot takes the
  first ``sample.valid[n]`` after the trigger. In asynchronous mode the slot has samples from the trigger
  on and uses the latest samples delivered by the bank, including any that arrive before the job is
  issued.
* Sine and cosine pairs. A result with ``angle.res_axis`` equal to n is written into slot n as the park
  pair or the output pair, according to ``angle.res_pair``.

A sample or pair that arrives in the trigger cycle belongs to the previous event and does not count for
the new one. Sample and pair registers take every delivery, but only a triggered slot counts it.

The slot is complete from the cycle after its last input arrived, and is checked in that cycle. It is
skipped when any checked channel of its samples was not settled or was faulted when the samples were
delivered. Channel c is checked when it is enabled (``AX_CTRL.CH_EN`` bit c) and bit c of
``SCHED_CTRL.CH_IGNORE`` is clear. A skipped slot is
emptied, the event is counted, and ``cfg.evt_skipped[n]`` pulses in the following cycle. A complete
slot that passes the check is ready.

Job events of a disabled axis are ignored. A slot is emptied without a count while its axis is disabled
and while ``pm.parked`` is high.

Ordering and issue
------------------

Of the ready slots the one with the earliest absolute deadline is issued, and equal deadlines go to the
lower axis number. Deadlines are compared by the sign of their 18-bit difference, so the order is
correct across a wrap of the time counter for deadlines less than 2^17 cycles apart. A running job is
never preempted.

A slot is picked in cycle c when ``pm.en_dp`` is high, ``job.busy`` is low, ``pm.park_stop`` is low,
no job was issued in cycle c-1 and ``cfg.apply`` is low in cycles c and c-1. ``job.issue`` pulses in
cycle c+1 with every field valid in that cycle. A slot whose last input arrives in cycle a is ready in
cycle a+1 and is issued in cycle a+2 at the earliest, or in cycle a+3 when the datapath clock has first
to be enabled. The scheduler is work-conserving: a ready slot is picked in every cycle that meets these
conditions, unless an apply is given instead (see Preparation and apply).

``pm.dp_request`` is high while a slot is ready, a preparation chunk is wanted or an apply reservation
is held, unless ``pm.park_stop`` is high, and in every cycle with ``job.issue``, so the datapath clock
stays on until ``job.busy`` takes over.

.. list-table::
   :header-rows: 1

   * - field
     - value at issue of a control job
   * - ``kind``
     - ``JOB_CONTROL``
   * - ``axis``
     - slot number
   * - ``law``
     - ``PRM_MODE.law`` of the active set in the pick cycle
   * - ``init``
     - see Integrator flags
   * - ``hold``
     - ``trip.override[n]`` in the pick cycle
   * - ``sample``
     - the four samples of the slot
   * - ``sin_park``, ``cos_park``, ``sin_out``, ``cos_out``
     - the pairs of the slot
   * - ``omega``
     - ``angle.omega[n]`` in the pick cycle
   * - ``id_ref``, ``iq_ref``
     - ``cfg.ref_dq[n]`` bits [15:0] and [31:16] in the pick cycle

Overruns
--------

An overrun is counted, and ``fault.overrun[n]`` and ``cfg.evt_overrun[n]`` pulse one cycle later, in two
cases:

* Refill. ``job_event[n]`` arrives while slot n is triggered and not being picked. The old inputs are
  dropped and the slot starts again for the new event.
* Late. The time counter reaches the deadline of a triggered slot, or of an issued control job, and
  ``job.done`` of that job has not come in an earlier cycle. This is counted once per job. A late slot
  is still issued when it is ready, and an issued job always completes.

When both happen to one axis in one cycle, one pulse is given and both counters advance.

Missed deadlines
----------------

Every skipped or refilled event of an axis adds one to its run of events without an issued job, and the
issue of a control job of the axis clears the run. When the run reaches ``SCHED_CTRL.MISSED_LIMIT``,
``fault.missed[n]`` pulses once. A limit of 0 disables the cause. The run is cleared while the axis is
disabled or the block is parked.

Preparation and apply
---------------------

While ``cfg.commit_pending[n]`` is high the axis has a parameter set to prepare: the scheduler issues
``SCHED_CTRL.PREP_CHUNKS`` jobs of kind ``JOB_PREPARE`` for the axis, one at a time. A chunk is picked
only in a cycle with no ready slot, so preparation never delays a job by more than the one chunk that is
already running. When several axes prepare at once the lowest axis number goes first. A preparation job
carries its axis in ``job.axis``, with ``init`` and ``hold`` low.

Once the chunks have all been issued, the set is applied by a one-cycle pulse on ``cfg.apply[n]``, in
a cycle after one in which ``job.busy`` and ``job.issue`` were low, so no chunk or job is running when
the active set changes:

* With a job. When slot n is picked and none of the reasons below holds, the scheduler pulses apply
  instead of issuing. The host copies the shadow set in the following cycle, so the active set is new
  two cycles after the apply pulse. With apply in cycle t, no job is picked in cycles t and t+1, and in
  cycle t+2 only slot n may be picked, so the job of axis n is issued in cycle t+3 and is the first job
  computed with the new set, its ``law`` included. The reservation holds until that issue. If slot n is
  no longer ready in cycle t+2 (a refill), the reservation ends without a pick in that cycle, and the
  next job of axis n uses the new set.
* Without a job. When the axis is disabled, ``trip.tripped[n]`` is high, the block is parked, or the
  current run of events without an issued job is not zero, apply pulses in the cycle after the
  condition is seen. No slot is picked in the cycle of apply and the cycle after.

``cfg.commit_pending[n]`` is ignored in the cycle of apply and the cycle after, while the host clears it.

Integrator flags
----------------

``job.hold`` is ``trip.override[n]``. ``job.init`` is set on a control job without hold when the axis has
an init request, or when the job's law is ``LAW_PI`` and the law of the active set in the previous cycle
was not (a law change to PI by apply). An init request is raised by ``trip.released[n]``, by a rising
``cfg.axis_enable[n]``, by the fall of ``pm.parked`` and in every cycle of ``trip.override[n]``. It is
cleared by the issue of a control job of the axis without hold. Jobs with hold therefore carry no init,
and the first job after the override ends carries it.

Latency measurement
-------------------

Each axis measures the cycles from ``sample.valid[n]`` to the next ``events.compares_ready[n]``: a
``compares_ready`` in cycle r after a valid in cycle v gives r - v. A new valid before
``compares_ready`` restarts the measurement, and a ``compares_ready`` without one is ignored. The last
and the largest values are kept, saturating at 0xFFFF. This is the figure compared with the block's
latency target.

Configuration
-------------

.. list-table::
   :header-rows: 1

   * - word
     - name
     - bits
     - field
     - reset
   * - 40
     - SCHED_CTRL
     - [7:0]
     - MISSED_LIMIT, events in a run without an issued job that raise the missed cause; 0 disables
     - 0
   * -
     -
     - [11:8]
     - PREP_CHUNKS, preparation chunks per commit (0 to 15)
     - 0
   * -
     -
     - [15:12]
     - CH_IGNORE, channels whose settled and fault flags do not stop a job
     - 0
   * -
     -
     - [16]
     - STATS_CLEAR, holds the counters and latency values of the axis at zero while set (the run of
       events without an issued job is state and is not cleared)
     - 0
   * - 41 to 47
     - \-
     - \-
     - reserved
     - 0

Status
------

.. list-table::
   :header-rows: 1

   * - word
     - name
     - bits
     - field
   * - 32
     - SCHED_JOBS
     - [31:0]
     - control jobs issued, wrapping
   * - 33
     - SCHED_OVERRUN
     - [15:0], [31:16]
     - refill overruns, late overruns, each saturating
   * - 34
     - SCHED_SKIPPED
     - [15:0], [31:16]
     - skipped events (saturating), current run of events without an issued job (saturating)
   * - 35
     - SCHED_LATENCY
     - [15:0], [31:16]
     - last and largest latency in cycles
   * - 36
     - SCHED_APPLY
     - [15:0], [31:16]
     - applies with a job, applies without a job, each saturating
   * - 37
     - SCHED_STATE
     - [0]
     - slot triggered
   * -
     -
     - [1]
     - slot holds samples
   * -
     -
     - [2]
     - park pair present
   * -
     -
     - [3]
     - output pair present
   * -
     -
     - [4]
     - a control job of the axis is running
   * -
     -
     - [5]
     - init request
   * -
     -
     - [11:8]
     - preparation chunks issued for the pending commit
   * - 38, 39
     - \-
     - \-
     - read zero

Every status word and counter is 0 after a core reset.

Resets
------

``rst_ni`` empties every slot, stops the tracking of a running job, clears the counters, the init
requests and the preparation counts, and returns every output to its idle value (no issue, no apply, no
pulse, ``dp_request`` low). The time counter restarts at 0. A core reset in the middle of a job leaves
nothing to complete: the datapath is reset by the same signal. The scheduler has no register in the
host reset domain. A host reset alone clears the axis enables and the pending commits at the host, so
every slot is emptied and no apply is given, while counters keep their values.

Assertions
----------

The bound checker ``sid_sched_checker`` states these properties:

* ``job.issue`` follows a cycle with ``pm.en_dp`` high, ``job.busy`` low and ``pm.park_stop`` low, and
  never comes in two consecutive cycles.
* Every slot that becomes ready is issued exactly once, or counted as a refill overrun, or emptied by a
  disable or park, and a control job is issued only for a ready slot.
* A skipped slot is never issued.
* ``cfg.apply[n]`` is followed by no issue for two cycles.
* A control job with hold has init low.
