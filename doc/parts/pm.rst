Power manager
=============

The power manager (``sid_pm``) holds the clock-gate wrappers of the four kinds of gated domain and the
registers that enable them, runs the park state machine, drives the operand isolation of the datapath,
and counts enabled cycles. It runs on the ungated clock ``clk_i``, and its state is reset by
``rst_ni``.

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
   * - ``presetn_i``
     - in
     - host reset, synchronous, active low; forces the enables high
   * - ``cfg``
     - ``sid_cfg_if.pm``
     - park request and axis enables; drives the counters, ``glb_status`` and ``evt_parked``
   * - ``pm``
     - ``sid_pm_if.pm``
     - enables, ``isolate_dp``, ``parked`` and ``park_stop`` to the units; activity from them
   * - ``angle``
     - ``sid_angle_if.pm``
     - ``req_valid``, a pending CORDIC request
   * - ``clk_dp_o``
     - out
     - datapath clock
   * - ``clk_cordic_o``
     - out
     - CORDIC clock
   * - ``clk_axis_o[3:0]``
     - out
     - clock of axis n (filters, hysteresis path and modulator)
   * - ``clk_cap_o``
     - out
     - capture buffer clock

Domain enables
--------------

Each gated clock comes from one ``sid_clock_gate`` whose enable is a register in the ``clk_i`` domain.
The register takes the value below at every clock edge, so a domain is clocked from the cycle after its
condition holds until the cycle after it ends. That one further clock edge lets the domain register its
own idle state.

.. list-table::
   :header-rows: 1

   * - enable
     - condition
   * - ``en_dp``
     - ``dp_request`` or ``dp_busy``
   * - ``en_cordic``
     - ``angle.req_valid`` or ``cordic_busy``
   * - ``en_axis[n]``
     - ``cfg.axis_enable[n]`` and the park state is not parked (see Park)
   * - ``en_cap``
     - ``cap_busy``

``isolate_dp`` is a register that takes the inverse of the ``en_dp`` condition, so it is low in exactly
the cycles in which ``en_dp`` is high outside reset. The datapath forces its multiplier operands to zero
while it is high.

Every enable is also high in each cycle in which ``rst_ni`` or ``presetn_i`` is low, because a
synchronous reset does not reach flops whose clock is stopped. Each enable register is set by either
reset, so the enables stay high in the first cycle after the reset ends.

Park
----

Park is entered while ``cfg.park_request`` (GLB_CTRL.PARK) is set and left when it is cleared.

.. list-table::
   :header-rows: 1

   * - state
     - ``park_stop``
     - ``parked``
     - axis domains
     - next state
   * - RUN
     - 0
     - 0
     - on when enabled
     - STOP when ``park_request`` is set
   * - STOP
     - 1
     - 0
     - on when enabled
     - RUN when ``park_request`` is cleared; PARKED when the state has lasted at least two cycles and in
       that cycle ``dp_request``, ``dp_busy``, ``angle.req_valid`` and ``cordic_busy`` are all low
   * - PARKED
     - 1
     - 1
     - off
     - WAKE when ``park_request`` is cleared
   * - WAKE
     - 1
     - 1
     - on when enabled
     - RUN after two cycles

The scheduler issues nothing while ``park_stop`` is high, and the two-cycle guard in STOP covers a job
issued in the cycle in which ``park_stop`` rose. ``cfg.evt_parked`` pulses in the first cycle of PARKED.
The axis enables fall one cycle after ``parked`` rises, so protection has already overridden the gates
when the modulators stop. On exit the axis enables rise one cycle after WAKE is entered and ``parked``
falls one cycle later, so every axis domain sees ``parked`` fall on a clock edge.

The datapath is not clocked while parked because the scheduler raises no ``dp_request``. The CORDIC and
capture enables follow their own conditions in every state: the CORDIC has no request while parked, and
a host read of the capture window while parked is served.

Counters
--------

The counters are 32 bits wide and wrap, so software measures an interval by the difference of two reads
modulo 2^32 (the total counter wraps after 10.7 s at 400 MHz). A counter adds one at each clock edge that
ends a cycle in which its enable is high, reset cycles of ``presetn_i`` included. All are 0 after a core
reset and hold 0 while ``rst_ni`` is low.

.. list-table::
   :header-rows: 1

   * - index in ``pm_count``
     - PM_COUNT name
     - counts cycles with
   * - 0
     - TOTAL
     - any
   * - 1
     - DP
     - ``en_dp``
   * - 2
     - CORDIC
     - ``en_cordic``
   * - 3 to 6
     - AXIS0 to AXIS3
     - ``en_axis[n]``
   * - 7
     - CAP
     - ``en_cap``

Status
------

GLB_STATUS is driven from ``cfg.glb_status`` and shows the current state.

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - [0]
     - PARKED, ``parked``
   * - [1]
     - PARK_STOP, ``park_stop``
   * - [3:2]
     - PARK_STATE: 0 RUN, 1 STOP, 2 PARKED, 3 WAKE
   * - [4]
     - EN_DP
   * - [5]
     - EN_CORDIC
   * - [9:6]
     - EN_AXIS, one bit per axis
   * - [10]
     - EN_CAP
   * - [11]
     - ISOLATE_DP
   * - [31:12]
     - zero

Resets
------

While ``rst_ni`` is low the park state returns to RUN, the counters clear, ``isolate_dp`` is set and
every enable is high. When ``presetn_i`` alone is low the enables are high and the counters keep
counting. The host's reset clears GLB_CTRL.PARK and the axis enables, so a parked block then passes
through WAKE to RUN and the axis domains follow the cleared enables once the reset ends.

Assertions
----------

The bound checker ``sid_pm_checker`` states that every enable is high in a cycle with either reset low,
that ``en_dp`` is high in the cycle after ``dp_request`` or ``dp_busy``, that the axis enables and
``en_dp`` are low from the second cycle of PARKED on (unless a reset was asserted in the previous
cycle), that ``parked`` implies ``park_stop``, and that
``evt_parked`` pulses only on the entry to PARKED.
