Modulator
=========

Each axis has one modulator (``sid_pwm``, parameter ``AXIS``). It runs the axis's up-down carrier,
produces the sample events, job events, deadlines and load points of the axis, turns the datapath's
alpha and beta voltages into three compares, and delivers six gate requests after dead time to the gate
stage. The carrier, the events and the gate-enable state run on the ungated clock ``clk_i``, so the
carrier phase survives clock gating. The reference stage, the compares, the dead-time stage and the
on-time measurement run on the axis clock ``clk_axis_i``. Both parts are reset by ``rst_ni``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction or modport
     - use
   * - ``clk_i``
     - in
     - ungated clock: carrier, events, gate enable
   * - ``clk_axis_i``
     - in
     - gated clock of the axis: reference stage, compares, dead time, on-time measurement
   * - ``rst_ni``
     - in
     - core reset, synchronous, active low
   * - ``cfg``
     - ``sid_cfg_if.pwm``
     - ``restart``, ``axis_enable``, ``evt_lock_lost``, active set ``prm``, CFG words 16 to 23; drives
       STATUS words 40 to 47
   * - ``events``
     - ``sid_event_if.pwm``
     - drives ``sample_event``, ``job_event``, ``deadline``, ``load_point``, ``compares_ready``
   * - ``vref``
     - ``sid_vref_if.pwm``
     - ``valid``, ``law``, ``v_alpha``, ``v_beta`` from the datapath
   * - ``comp``
     - ``sid_comp_if.pwm``
     - ``current_pos``, ``current_neg`` per phase, for dead-time compensation
   * - ``sw``
     - ``sid_switch_if.pwm``
     - switching states of the hysteresis path; drives ``ontime`` and ``ontime_valid``
   * - ``trip``
     - ``sid_trip_if.unit``
     - ``released``
   * - ``gate``
     - ``sid_gate_if.pwm``
     - drives ``request`` and ``running``
   * - ``pm``
     - ``sid_pm_if.unit``
     - ``en_axis``, ``parked``

The module drives only index ``AXIS`` of each interface array.

Carrier
-------

The carrier period P is PRM_PERIOD [15:0] in cycles, with values below 16 taken as 16. One carrier
period lasts 2P cycles. Each cycle has a phase index x from 0 to 2P-1 and a carrier value:

* rising half, x from 0 to P-1: value x;
* falling half, x from P to 2P-1: value 2P-x, so P down to 1.

The zero vertex is the cycle with x = 0 and the period vertex the cycle with x = P. The rising midpoint
is the cycle with x = floor(P/2), and the falling midpoint the cycle with x = 2P - floor(P/2).

P changes only at a vertex. The new value holds from the vertex cycle on: a new P taken at the zero
vertex sets the length of the rising half that starts there, and a new P taken at the period vertex gives
that vertex the carrier value of the new P. P comes from three places, in this priority:

#. The PERIOD latched with the compares (see Reference stage) takes effect at the vertex at which the
   compares are transferred, or under immediate load at the first vertex after the transfer.
#. While ``gate.running`` is low, P takes the active PRM_PERIOD at every zero vertex.
#. Otherwise P holds.

After reset and on every ``cfg.restart`` pulse (the four modulators see the same pulse) the carrier
restarts at its programmed phase CFG_PWM_PHASE: the cycle after the reset ends, or after the cycle
with ``restart`` high, has x = PHASE. A PHASE of 2P or more restarts at x = 0. At reset P is the
active PRM_PERIOD, and at a restart P holds, also when the carrier restarts at a vertex. A PERIOD that
would have taken effect there waits for the next vertex, and rule 2 waits for the next zero vertex. A
quarter-period stagger of four axes with P = 1000 is PHASE = 0, 500, 1000 and 1500. A restart moves the
carrier of a running axis and can shorten one pulse, so it is meant to be issued while the axes are
disabled.

Compares and gate requests
--------------------------

Phase k (0 to 2, leg k) has a compare c in use. Its switching state in cycle x is high (high side
requested) when

  x < c  or  x >= 2P - c

so the high side is requested for 2c cycles per period, centred on the start of the zero vertex. c = 0
is 0% (never high) and any c >= P is 100% (always high). In hysteresis law (below) the switching
state is the latest ``sw.state[AXIS][k]`` instead.

The dead-time stage turns the switching state s into gate requests. With DT_HIGH and DT_LOW from
CFG_PWM_DEAD, ``gate.request[AXIS][2k]`` (high side) in cycle t+1 is high when s was high in every cycle
from t - DT_HIGH to t, and ``gate.request[AXIS][2k+1]`` (low side) in cycle t+1 is high when s was low in
every cycle from t - DT_LOW to t. The off-to-on gap between the two requests of a leg is therefore
exactly DT_HIGH cycles before a high-side turn-on and DT_LOW cycles before a low-side turn-on, and a
dead time of 0 switches both in the same cycle. The gate stage adds one register, so ``gate_o`` in cycle
t+2 follows the carrier in cycle t. Both requests of a phase are low while the phase is not started (see
Gate enable).

Reference stage
---------------

In the cycle v in which ``vref.valid[AXIS]`` is high the stage samples ``v_alpha``, ``v_beta``, ``law``,
the active PRM_PERIOD (clamped to 16 or more, written P' below) and ``comp.current_pos`` and
``current_neg`` of the axis. The compares are computed in integers with 17 fraction bits
(a1, a2 are v_alpha and v_beta as 16-bit signed integers, ``>>>`` is an arithmetic shift, which rounds
towards minus infinity):

.. list-table::
   :header-rows: 1

   * - step
     - value
   * - inverse Clarke
     - va = 4 a1;  s = (113512 a2 + 2^14) >>> 15;  vb = s - 2 a1;  vc = -s - 2 a1
   * - min-max injection
     - hi = max(va, vb, vc), lo = min(va, vb, vc); for each phase d = (2 v + 2^17 - hi - lo) >>> 1,
       limited to 0..2^17
   * - scaling and compensation
     - c = (d P' + 2^16 + e AMOUNT 2^17) >>> 17, limited to 0..P'; e = +1 when ``current_pos`` of the
       phase was high, -1 when only ``current_neg`` was high, 0 otherwise
   * - minimum pulse
     - if 0 < c and 2c < DT_HIGH + MIN_PULSE then c = 0; otherwise, if c < P' and
       2 (P' - c) < DT_LOW + MIN_PULSE then c = P'

The minimum-pulse test uses the widths the gates will show: a high-side pulse is 2c - DT_HIGH cycles
and a low-side pulse 2(P' - c) - DT_LOW cycles. AMOUNT is in compare counts, one count moving each
edge by one cycle. DT_HIGH, DT_LOW, MIN_PULSE and AMOUNT are read during the computation and must not be
changed while a reference is in the stage. The scaling uses one 16 x 18 multiplier for the three phases,
one product per cycle. The multiplier has two pipeline stages: the first forms the products with the low
and the high byte of P', the second adds them.

The three compares, P' and the law are written into the shadow at the end of cycle v+9, and
``event.compares_ready[AXIS]`` is high in cycle v+10. A new valid may come every three cycles. A second
result before the shadow is transferred replaces the first.

Load points
-----------

The load mode is PRM_MODE.load_mode of the active set.

.. list-table::
   :header-rows: 1

   * - load_mode
     - load point
   * - LOAD_ZERO
     - every zero vertex
   * - LOAD_PERIOD
     - every period vertex
   * - LOAD_BOTH
     - every vertex
   * - LOAD_IMMEDIATE
     - the cycle after ``compares_ready``

``event.load_point[AXIS]`` is high in every load-point cycle of a vertex mode, and under immediate load
in each cycle that follows a transfer. The shadow is transferred into a load-point cycle when, in the
cycle before, it held compares that had not been transferred (``compares_ready`` in that cycle
counts) and ``running`` was not being cleared (see Gate enable). Compares ready in cycle r therefore load
at a load point in cycle r+1 at the earliest, and under immediate load in cycle r+1.

A transfer sets each phase's target. A phase takes its target as the compare in use in the first cycle,
from the transfer on, in which one of these holds:

* the switching state is the same under the compare in use and under the target;
* the cycle is a vertex, both compares are 0 or at least P, and the compare in use has been in use since
  the previous vertex;
* the phase is not started (see Gate enable).

A phase that took its target by the second rule takes no other target before the next vertex. In the
usual case (the new pulse overlaps the old one at the vertex) every phase takes its target at the
load point. Under these rules no phase makes more than one edge in a half period, and no gate pulse
narrower than MIN_PULSE appears, under every load mode, as long as PERIOD, DT_HIGH, DT_LOW and MIN_PULSE
stay unchanged and MIN_PULSE plus either dead time is at most P. A target replaced by a newer transfer
before it was taken is never used.

The law latched with the compares takes effect at the transfer: LAW_HYST_VAR and LAW_HYST_LIM select
the hysteresis switching states, LAW_PI and LAW_DEADBEAT the compares.

Gate enable
-----------

``gate.running[AXIS]`` goes high at the first transfer of compares written since it was last cleared,
and is high in that load-point cycle. It is cleared, and the shadow emptied, in the cycle after any of:

* ``cfg.axis_enable[AXIS]`` low, ``pm.parked`` high or ``pm.en_axis[AXIS]`` low (held clear while any
  of them lasts);
* ``trip.released[AXIS]``;
* ``cfg.evt_lock_lost[AXIS]``, the pulse with which the sigma-delta bank reports that the axis has
  lost lock.

Compares count as written when their ``compares_ready`` comes after the last cycle with a cause, even
if their ``vref.valid`` came before it. While ``running`` is low every request is low.

After a loss of lock the samples of the axis are unsettled for three decimations and no job is issued
for them, so the compares that set ``running`` again come from the first job issued after the samples
have settled, or from a job that was already in the datapath at the pulse. A ``job_event`` that brings
no new compares (a job that was not issued or was late) does not clear ``running``. The compares in use
hold, and a run of sample events without an issued job is a trip cause of protection.

After ``running`` rises each phase starts separately, so that its first pulse and gap are whole. With
c its compare in use, a phase starts in the first cycle with ``running`` high that is the cycle
x = 2P - c, for 0 < c < P, or a vertex, for c = 0 or c >= P. Under a hysteresis law it starts at once. Its requests stay
low until then, and its dead-time history counts from the cycles before, so a high-side pulse that
starts the phase is delayed by DT_HIGH as usual.

Events
------

The sample mode is PRM_MODE.sample_mode of the active set.

.. list-table::
   :header-rows: 1

   * - sample_mode
     - carrier points
   * - SMP_ZERO
     - zero vertices
   * - SMP_PERIOD
     - period vertices
   * - SMP_BOTH
     - both vertices
   * - SMP_QUAD
     - both vertices and both midpoints

``event.sample_event[AXIS]`` is high in the cycle EVENT_DELAY cycles after each carrier point (in the
carrier point's cycle for a delay of 0). Four delays can run at once, so EVENT_DELAY must be shorter
than four sample intervals. A carrier point that finds all four busy gives no event and is counted in
STATUS PWM_EVENTS.

Sample and job events are given only while the axis is enabled (AX_CTRL.ENABLE), its domain clock
runs (``pm.en_axis``) and the block is not parked, as seen in the cycle before the event. The carrier
and the delays keep running otherwise, so the events of an axis come back at the right phase when it is
enabled again.

A restart drops every event whose delay has not run out, so no ``sample_event`` is high in the cycle
after the ``restart`` pulse, and the first cycle after a restart (x = PHASE) is not a carrier point.

In synchronous mode (PRM_MODE.async_enable = 0) ``event.job_event[AXIS]`` is ``sample_event``. In
asynchronous mode it is the loop timer, which pulses every T cycles, T being PRM_TIMER [15:0] with values
below 16 taken as 16. The timer restarts with the carrier (reset and ``restart``), pulses first T cycles
later, and reads T again at every pulse. Sample events continue at the carrier points in asynchronous
mode.

``event.deadline[AXIS]`` is valid in every ``job_event`` cycle. In asynchronous mode it is T. In
synchronous mode with a vertex load mode it is the number of cycles from the job event to the next load
point strictly after it, computed from the carrier value y and the P of the job-event cycle: on the
rising half, P - y to the period vertex and 2P - y to the zero vertex; on the falling half, y to the zero
vertex and y + P to the period vertex; LOAD_BOTH takes the smaller. In synchronous mode with immediate
load it is the interval from the event's carrier point to the next carrier point of the sample mode:
2P for SMP_ZERO and SMP_PERIOD, P for SMP_BOTH, and for SMP_QUAD floor(P/2) from the zero vertex and the
falling midpoint, P - floor(P/2) from the rising midpoint and the period vertex.

Events run whether the axis is enabled or not.

Hysteresis law and on-time measurement
--------------------------------------

The modulator keeps the latest ``sw.state[AXIS]``, taken in each cycle with ``sw.valid[AXIS]`` high.
Under a hysteresis law it is the switching state of the three phases, ahead of the dead-time stage.

In every law, each phase counts the cycles in which its switching state is high. At the end of each
``sample_event`` cycle the three counts (saturating at 65535) go to ``sw.ontime[AXIS][k]``, which then
hold until the next event, and ``sw.ontime_valid[AXIS]`` is high in the following cycle. A count covers
the cycles from one sample event up to the cycle before the next. The axis clock must run for the count to
advance.

Configuration
-------------

All words reset to 0 with the host. Bits not listed are reserved.

.. list-table::
   :header-rows: 1

   * - word
     - name
     - bits
     - field
   * - 16
     - CFG_PWM_PHASE
     - [16:0]
     - PHASE, carrier phase index at restart
   * - 17
     - CFG_PWM_EVENT
     - [15:0]
     - EVENT_DELAY, cycles from a carrier point to its sample event (read by the angle unit too)
   * - 18
     - CFG_PWM_DEAD
     - [7:0], [15:8]
     - DT_HIGH, cycles before a high-side turn-on; DT_LOW, cycles before a low-side turn-on
   * - 19
     - CFG_PWM_MIN
     - [15:0]
     - MIN_PULSE, shortest gate pulse in cycles
   * - 20
     - CFG_PWM_COMP
     - [7:0]
     - AMOUNT, dead-time compensation in compare counts
   * - 21 to 23
     - \-
     - \-
     - reserved

The modulator reads PRM_MODE (law, sample_mode, async_enable, load_mode), PRM_PERIOD [15:0] and
PRM_TIMER [15:0] of the active set.

Status
------

.. list-table::
   :header-rows: 1

   * - word
     - name
     - bits
     - field
   * - 40
     - PWM_CARRIER
     - [15:0], [16], [17], [20:18], [21], [22]
     - carrier value; 1 on the rising half; ``running``; phases started; hysteresis law in use; a
       PERIOD waits for its vertex
   * - 41
     - PWM_PERIOD
     - [15:0], [31:16]
     - P in use; P latched in the shadow
   * - 42
     - PWM_COMPARE01
     - [15:0], [31:16]
     - compare in use of phases 0 and 1
   * - 43
     - PWM_COMPARE2
     - [15:0]
     - compare in use of phase 2
   * - 44
     - PWM_COUNT
     - [15:0], [31:16]
     - transfers; ``cfg.evt_lock_lost`` pulses of the axis (both wrap)
   * - 45
     - PWM_EVENTS
     - [15:0]
     - carrier points without a free delay (wraps)
   * - 46, 47
     - \-
     - \-
     - read 0

Reset
-----

A core reset restarts the carrier at PHASE with the active PRM_PERIOD, restarts the loop timer, drops
pending events (the first cycle after the reset is not a carrier point, even at PHASE = 0), empties the shadow, sets every compare in use and target to 0, the switching states to
0 and the on-time counts to 0, and clears ``running``. The modulator then needs fresh compares before it
requests any gate. A reset of the host alone changes the configuration words and the active set, which
take effect as listed above.
