Protection and gate stage
=========================

Protection (``sid_prot``) latches the trip causes of the four axes and holds the gate stage, the last
register before ``gate_o``. It is the only place where a safe state is applied. It runs on the ungated
clock ``clk_i`` and is reset by ``rst_ni``, so it acts while any domain is gated.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction or modport
     - use
   * - ``clk_i``
     - in
     - clock, ungated
   * - ``rst_ni``
     - in
     - core reset, synchronous, active low
   * - ``drv_fault_ni[11:0]``
     - in
     - driver fault of axis n leg k at bit 3n+k, active low, asynchronous
   * - ``gate_o[23:0]``
     - out
     - axis n leg k: bit 6n+2k high side, bit 6n+2k+1 low side; high turns the switch on
   * - ``cfg``
     - ``sid_cfg_if.prot``
     - ``axis_enable``, ``safe_state``, ``rearm``, CFG words 32 to 39 and 18; drives STATUS words 24 to
       31 and ``evt_trip``
   * - ``comp``
     - ``sid_comp_if.prot``
     - ``over_high``, ``under_low`` threshold flags of every channel
   * - ``fault``
     - ``sid_fault_if.prot``
     - stuck, missing clock, lock, encoder (levels); overrun, missed (pulses)
   * - ``gate``
     - ``sid_gate_if.prot``
     - ``request`` of every axis from its modulator
   * - ``trip``
     - ``sid_trip_if.prot``
     - drives ``tripped``, ``override``, ``released``
   * - ``pm``
     - ``sid_pm_if.unit``
     - ``parked``

Trip causes
-----------

Each axis has 19 causes. A cause has a live condition, evaluated every cycle:

.. list-table::
   :header-rows: 1

   * - bit
     - cause
     - live condition of axis n
   * - 0 to 3
     - CAUSE_CMP_HIGH0..3
     - ``comp.over_high[n][c]``, channel c
   * - 4 to 7
     - CAUSE_CMP_LOW0..3
     - ``comp.under_low[n][c]``, channel c
   * - 8 to 10
     - CAUSE_DRV_FAULT0..2
     - ``drv_fault_ni[3n+k]`` low, after a two-flop synchronizer
   * - 11
     - CAUSE_ENCODER
     - ``fault.encoder[n]``
   * - 12
     - CAUSE_STUCK
     - ``fault.stuck[n]``
   * - 13
     - CAUSE_CLK_MISSING
     - ``fault.clk_missing[n]``
   * - 14
     - CAUSE_LOCK
     - ``fault.lock_fault[n]``
   * - 15
     - CAUSE_OVERRUN
     - ``fault.overrun[n]`` pulse
   * - 16
     - CAUSE_MISSED
     - ``fault.missed[n]`` pulse (the scheduler counts the run of events without a job)
   * - 17
     - CAUSE_GATE_CONFLICT
     - ``gate.request[n]`` asks for both gates of a leg
   * - 18
     - CAUSE_RESET
     - never live; latched by the core reset

A cause whose live condition is high in cycle t and whose bit is set in PROT_ENABLE is latched from cycle
t+1. CAUSE_RESET ignores its enable: it is latched on every axis in the first cycle after the core reset.
A latched cause stays latched until it is re-armed.

Axis n is tripped (``trip.tripped[n]``) in every cycle in which it has a latched cause, or another axis
m has a latched cause whose bit is set in m's PROT_SCOPE (scope all axes). The scope bit of CAUSE_RESET
is ignored. ``cfg.evt_trip[n]`` pulses in the first cycle of a trip.

A ``cfg.rearm[n]`` pulse in cycle t clears, at the end of t, each latched cause of axis n whose live
condition is low in cycle t. A cause whose condition is still present stays latched, and a condition
in the rearm cycle latches as usual. Pulse causes and CAUSE_RESET are therefore cleared by any re-arm.
A cause of axis m with scope all trips axis n until axis m is re-armed.

Gate stage
----------

In each cycle the stage computes every gate of the next cycle. Per axis, the first case that applies
gives the target of the six gates:

.. list-table::
   :header-rows: 1

   * - case
     - high sides
     - low sides
   * - tripped, stored safe state all-off
     - off
     - off
   * - tripped, stored safe state low-side short
     - off
     - on
   * - ``cfg.axis_enable[n]`` low or ``pm.parked`` high
     - off
     - off
   * - otherwise, for each leg
     - ``request`` bit 2k, or off when both bits of the leg are requested
     - ``request`` bit 2k+1, or off when both are requested

The safe state is ``cfg.safe_state[n]`` (AX_CTRL.SAFE) in the first cycle of the trip and is stored with
the trip: it holds, whatever AX_CTRL.SAFE does, until the axis is no longer tripped.

A gate that is off in ``gate_o`` turns on in cycle t+1 only when the other gate of its leg has been off
in ``gate_o`` for at least its dead time in the cycles up to t: DT_HIGH for a high side and DT_LOW for a
low side, from CFG_PWM_DEAD (word 18) of the axis, counted up to 255. Until then it stays off. A gate
that is on stays on while its target is high. This guard holds at every boundary of an override, so the
high side that the modulator requests when a trip is re-armed waits for the low side of the short, and
under the low-side short each low side turns on DT_LOW cycles after its high side went off, and a low
side that is already on stays on. In normal operation the modulator's own dead time already meets the
guard, which then adds no delay.

``trip.override[n]`` is high while the axis is tripped, disabled or parked, and ``trip.released[n]`` is
high in the first cycle in which override is low again.

Trip timing
-----------

A comparator flag that is high in cycle t (a register in the sigma-delta bank) latches its cause at the
end of t, and ``gate_o`` turns every high side of the axis off, and every gate under the all-off state,
from cycle t+2. That is three register stages and two cycles from the flag, inside the 10-cycle bound
from the filter output. Under the low-side short the low sides reach the safe state DT_LOW cycles after
their high sides went off. A driver-fault pin adds the two synchronizer cycles.

Configuration
-------------

All words reset to 0 with the host. Bits not listed are reserved.

.. list-table::
   :header-rows: 1

   * - word
     - name
     - bits
     - field
   * - 32
     - PROT_ENABLE
     - [18:0]
     - bit c enables cause c (bit 18 is ignored)
   * - 33
     - PROT_SCOPE
     - [18:0]
     - bit c set: cause c trips every axis; clear: its own axis only (bit 18 is ignored)
   * - 34 to 39
     - \-
     - \-
     - reserved

Status
------

.. list-table::
   :header-rows: 1

   * - word
     - name
     - bits
     - field
   * - 24
     - PROT_LATCHED
     - [18:0]
     - latched causes of the axis
   * - 25
     - PROT_LIVE
     - [18:0]
     - live conditions of the axis, enabled or not
   * - 26
     - PROT_STATE
     - [0], [1], [2], [7:4]
     - tripped; override; safe state (1 low-side short), the stored one while tripped; axes whose
       scope-all causes trip every axis
   * - 27
     - PROT_GATES
     - [5:0]
     - ``gate_o`` bits of the axis
   * - 28
     - PROT_TRIPS
     - [15:0]
     - trips of the axis (wraps)
   * - 29 to 31
     - \-
     - \-
     - read 0

Reset
-----

A core reset sets every gate off, clears every cause but CAUSE_RESET, which it latches on every axis,
and clears the stored safe states, the dead-time guard counts and the trip counts. Every axis is
therefore tripped after a core reset until it is re-armed. A host reset alone clears AX_CTRL.ENABLE,
so every axis goes to all-off through the disable case, and any trip stays latched.
