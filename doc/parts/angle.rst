Angle, speed and CORDIC
=======================

The angle unit (``sid_angle``) tracks one incremental ABZ encoder and three Hall inputs per axis. It
keeps the position, the electrical angle and the electrical speed of every axis, records the angle
at each sampled carrier point, and asks the shared CORDIC (``sid_cordic``) for the two sine and
cosine pairs that each job needs. ``sid_angle`` runs on the ungated clock ``clk_i``, so encoder
tracking continues while the block is parked. ``sid_cordic`` runs on the gated CORDIC clock. Both are
reset by ``rst_ni``.

Ports
-----

.. list-table:: ``sid_angle``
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
   * - ``enc_a_i``, ``enc_b_i``, ``enc_z_i``
     - \-
     - encoder channels, bit n for axis n, asynchronous
   * - ``hall_i``
     - \-
     - Hall inputs, bits 3n to 3n+2 for axis n (H1 to H3), asynchronous
   * - ``cfg``
     - ``sid_cfg_if.angle``
     - CFG words 24 to 31 and the pwm event delay; drives STATUS words 16 to 23 and ``evt_index``
   * - ``event``
     - ``sid_event_if.angle``
     - ``sample_event`` and ``job_event`` per axis
   * - ``angle``
     - ``sid_angle_if.angle``
     - requests to the CORDIC; ``theta`` and ``omega`` per axis
   * - ``fault``
     - ``sid_fault_if.angle``
     - ``encoder`` trip cause per axis, a level

.. list-table:: ``sid_cordic``
   :header-rows: 1

   * - port
     - modport
     - use
   * - ``clk_i``
     - \-
     - gated CORDIC clock
   * - ``rst_ni``
     - \-
     - core reset, synchronous, active low
   * - ``pm``
     - ``sid_pm_if.cordic``
     - ``en_cordic``; drives ``cordic_busy``
   * - ``angle``
     - ``sid_angle_if.cordic``
     - requests in, sine and cosine results out

Encoder decoding
----------------

Each of A, B and Z passes the two-flop synchronizer and a glitch filter. The filter output takes a
new level once the synchronized input has held it for GLITCH + 1 consecutive cycles, so a pulse of
GLITCH cycles or less is removed. GLITCH = 0 passes every level one cycle after the synchronizer.

The filtered A and B are decoded in x4 mode. The position counts up (forward) on the sequence
AB = 00, 10, 11, 01, 00, that is, when A leads B, and down on the reverse sequence. A change of A
and B in the same cycle is an illegal transition. It is not counted and, when ILLEGAL_CHECK is set,
it raises the illegal flag. The position register takes a count at the (GLITCH + 4)th rising clock
edge, counting the edge that first samples the new pin level as the first. The counter can take one
count per cycle, so with GLITCH = G the highest speed is one count per G + 1 cycles.

The position runs from 0 to CPR - 1. A count up from CPR - 1 gives 0 and a count down from 0 gives
CPR - 1. A change of CPR or POLE_PAIRS, and a core reset, set the position to 0.

Index
~~~~~

The index event is the rising edge of filtered Z. It pulses ``cfg.evt_index[n]`` and captures the
position, including a count made in the same cycle, into INDEX_POS. The first index after reset or
after a change of CPR or POLE_PAIRS sets the reference. At every later index the deviation is the
captured position minus the reference, taken modulo CPR into the range -CPR/2 to CPR/2. When
INDEX_CHECK is set and the magnitude of the deviation exceeds INDEX_TOL, the count flag is raised.
A check within the tolerance clears both the count flag and the illegal flag. When INDEX_RESET is set
the reference is 0 and each index sets the position to 0 after the check, which also sets the
mechanical angle to zero. A Z pulse that is wider than one state is captured one count later in
reverse than forward, so INDEX_TOL must be at least 1 for such an encoder.

Angle
-----

Angles are unsigned 32-bit fractions of a turn. The electrical angle per count is::

   EINC = floor(POLE_PAIRS x 2^56 / CPR)

in units of 2^-56 turn. It is computed by the shared divider after reset and after every change of
CPR or POLE_PAIRS. The configuration is valid when POLE_PAIRS >= 1 and 4 x POLE_PAIRS <= CPR, so
that one count is at most a quarter of an electrical turn. An invalid configuration sets CFG_ERROR,
makes EINC zero and leaves the angle at OFFSET. Until the increment is known (READY is 0) counts are
ignored, and the position and the angle stay at zero.

The unit accumulates the electrical angle of the counter position, E, modulo 2^56 with every count
(E + EINC up, E - EINC down). E is set to zero when the position wraps to 0 and to 2^56 - EINC when
it wraps to CPR - 1, so the rounding of EINC never builds up over more than one revolution.

Between counts the angle is extrapolated from the angle of the last edge at the measured speed. On a
forward edge that angle is E of the new position, and on a reverse edge it is E + EINC (the edge
between the old and the new position). With E40 = floor(E / 2^16) and EINC40 = floor(EINC / 2^16),
both in units of 2^-40 turn, the extrapolation D is set to 0 by every count and otherwise becomes
min(D + \|omega\|, EINC40) in every cycle, so the angle never runs more than one count past the last
edge. The live electrical angle is::

   theta = floor(A / 2^8) + OFFSET   (mod 2^32)

with A = E40 + D after a forward count and A = E40 + EINC40 - D after a reverse count (mod 2^40).
``angle.theta[n]`` and STATUS word THETA follow the position three cycles later, so a change on the
pins reaches theta at the (GLITCH + 7)th rising edge, counting the edge that first samples it as the
first. L = GLITCH + 7 is this latency in cycles.

Speed
-----

Speed is measured by period over a window of W = 2^SPEED_WINDOW counts in one direction. The window
starts at a count and ends at the W-th count after it. With T the cycles between those two counts,
the electrical speed is::

   |omega| = min(floor(floor(EINC x W / T) / 2^16), 2^31 - 1)

in units of 2^-40 turn per cycle, and the next window starts at the count that ended the previous
one. ``angle.omega[n]`` is signed: positive forward, negative reverse. A count in the other direction
sets omega to zero and starts a new window, so the first speed after a reversal follows W counts
later. A window longer than 2^24 - 1 cycles gives no result.

The estimate is capped at one count per time since the last edge. Once the extrapolation has reached
its limit, the unit divides EINC by the cycles since the last edge (W = 1 in the formula above) and
lowers the magnitude of omega to that value when it is smaller. This repeats while the extrapolation stays at its
limit, so the speed falls as 1/t after the rotor stops. When SPEED_TIMEOUT cycles have passed
without a count, omega becomes zero, STOPPED is set, and the next count starts a new window.

Shared divider
~~~~~~~~~~~~~~

One restoring divider serves the four axes and makes one quotient bit per cycle. An increment
(56 quotient bits) occupies it for 57 cycles and a speed or cap division (48 bits) for 49. Increment
requests are served first, lowest axis first, and speed and cap requests in round-robin order over
the axes. An axis has at most one speed or cap request waiting, and a newer window replaces a
waiting one. A result whose axis was reset, reversed or timed out while it was computed is dropped.
The speed is therefore updated at most about 250 cycles after the count that ends a window when all
four axes compete, and 50 cycles after it when the divider is free.

Event angles and CORDIC requests
--------------------------------

At ``event.sample_event[n]`` the unit takes theta and omega of axis n and records the vertex angle,
the angle at the carrier point that the sample represents::

   VERTEX = theta + floor((omega x (L - DELAY) + 128) / 2^8)   (mod 2^32)

where DELAY is bits 15:0 of the pwm CFG word CFG_PWM_FIRST + 1 (the event delay) and L = GLITCH + 7
puts back the latency from the pins to theta. At ``event.job_event[n]`` it takes theta and omega
again and forms the output angle::

   OUT = theta + floor((omega x (ADVANCE + L) + 128) / 2^8)   (mod 2^32)

and then requests PAIR_PARK at the latest VERTEX and PAIR_OUT at OUT. Theta and omega are the values
present in the cycle of the event. When both events fall in the same cycle (synchronous mode) the
PAIR_PARK request uses the vertex of that sample event.

Both angles are formed on one shared multiplier that takes one angle per cycle, vertices first and
lowest axis first, three cycles from issue to result. Requests go to the CORDIC one per cycle on
``req_valid`` and ``req_ready``, lowest axis first and PAIR_PARK before PAIR_OUT within an axis. A
request stays valid with the same contents until it is accepted. With no other axis active and
``req_ready`` high, PAIR_PARK is accepted at the sixth rising edge after the edge that samples
``job_event`` and PAIR_OUT at the seventh. A job event that arrives while the previous request of
the same pair has not been presented replaces it, so an axis never has more than one request of
each pair waiting.

Hall inputs
-----------

The three Hall inputs of an axis pass the synchronizer and the glitch filter with the encoder's
GLITCH. The code H3 H2 H1 is decoded into a 60 degree sector as follows, forward rotation running
from sector 0 to sector 5. Codes 000 and 111 are invalid. While the filtered code is invalid and
HALL_CHECK is set, the Hall flag is raised.

.. list-table::
   :header-rows: 1

   * - code H3 H2 H1
     - 001
     - 011
     - 010
     - 110
     - 100
     - 101
     - 000, 111
   * - sector
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 7 (invalid)

When the angle source of the axis (``cfg.angle_src[n]``) selects the Hall sensors, the sectors take
the place of the encoder counts. The position is the sector number and E is the sector times
EINC_HALL = floor(2^56 / 6), so theta is OFFSET at the start of sector 0. A step to the next sector
counts up, a step to the previous sector counts down, and a jump over a sector is an illegal
transition. Speed, extrapolation, cap and timeout work as for the encoder with EINC_HALL in place of
EINC. The index and the count check are not used, and READY is 1. A change of the angle source
restarts tracking in the same way as a change of CPR, without a new division.

Encoder fault
-------------

``fault.encoder[n]`` is high while the illegal flag, the count flag or the Hall flag of axis n is
set. The illegal and count flags are cleared by an index whose check passes, or by clearing their
enable bit. The Hall flag follows the filtered code. The flags are registered, so the fault rises
one cycle after the event that sets a flag.

Configuration words
-------------------

Every field resets to 0 with the host's register file. Reserved bits are ignored.

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - field
     - function
   * - 24 ENC_CPR
     - 23:0
     - CPR
     - counts per mechanical revolution, in x4 counts
   * - 25 ENC_POLES
     - 7:0
     - POLE_PAIRS
     - pole pairs of the motor, 1 to 255
   * - 26 ENC_OFFSET
     - 31:0
     - OFFSET
     - electrical angle at position 0, fraction of a turn
   * - 27 ENC_FILTER
     - 7:0
     - GLITCH
     - glitch filter length in cycles, for A, B, Z and the Hall inputs
   * - 28 ENC_INDEX
     - 23:0
     - INDEX_TOL
     - largest deviation at an index that passes the check, in counts
   * -
     - 24
     - INDEX_CHECK
     - count check at each index enabled
   * -
     - 25
     - INDEX_RESET
     - position set to 0 at each index
   * -
     - 26
     - ILLEGAL_CHECK
     - illegal transitions raise the illegal flag
   * -
     - 27
     - HALL_CHECK
     - invalid Hall codes raise the Hall flag
   * - 29 ENC_SPEED
     - 2:0
     - SPEED_WINDOW
     - log2 of the window in counts, 0 to 5 (6 and 7 act as 5)
   * -
     - 31:8
     - SPEED_TIMEOUT
     - cycles without a count after which the speed is zero; 0 keeps the speed at zero
   * - 30 ENC_ADVANCE
     - 15:0
     - ADVANCE
     - inverse-Park advance in cycles, unsigned
   * - 31
     - \-
     - \-
     - reserved

The event delay DELAY is read from the pwm word CFG_PWM_FIRST + 1, bits 15:0.

Status words
------------

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - field
     - content
   * - 16 ENC_POSITION
     - 23:0
     - POSITION
     - position counter
   * - 17 ENC_INDEX_POS
     - 23:0
     - INDEX_POS
     - position captured at the last index
   * - 18 ENC_THETA
     - 31:0
     - THETA
     - live electrical angle, as ``angle.theta[n]``
   * - 19 ENC_OMEGA
     - 31:0
     - OMEGA
     - electrical speed, as ``angle.omega[n]``
   * - 20 ENC_FLAGS
     - 0
     - READY
     - increment known or Hall source selected, angle tracking
   * -
     - 1
     - CFG_ERROR
     - POLE_PAIRS is 0 or 4 x POLE_PAIRS > CPR
   * -
     - 2
     - REVERSE
     - last count was down
   * -
     - 3
     - STOPPED
     - speed timeout reached
   * -
     - 4
     - INDEX_SEEN
     - the count check has a reference
   * -
     - 5
     - ILLEGAL
     - illegal flag
   * -
     - 6
     - COUNT_ERROR
     - count flag
   * -
     - 7
     - HALL_ERROR
     - Hall flag
   * -
     - 10:8
     - HALL_CODE
     - filtered Hall code H3 H2 H1
   * -
     - 14:12
     - HALL_SECTOR
     - sector, 7 when the code is invalid
   * -
     - 18:16
     - ABZ
     - filtered Z, B, A (bit 18 Z)
   * - 21 ENC_ERRORS
     - 15:0
     - ILLEGAL_COUNT
     - illegal transitions seen, saturating, cleared by reset
   * -
     - 31:16
     - INDEX_ERRORS
     - failed count checks, saturating, cleared by reset
   * - 22 ENC_INDEX_DEV
     - 31:0
     - INDEX_DEV
     - deviation of the last checked index, signed counts
   * - 23 ENC_EINC
     - 31:0
     - EINC_HIGH
     - EINC / 2^24, the electrical angle per count in units of 2^-32 turn

CORDIC
------

The CORDIC turns an angle into its sine and cosine. It folds the angle into the quadrant around
zero (-1/8 to 1/8 turn), runs sixteen rotation-mode iterations with arctangents in units of 2^-32
turn on 34-bit vectors, and corrects the result to first order with the residual angle r (in
radians): sin = s + r c, cos = c - r s. It then rotates the pair back into its quadrant and rounds it
to Q2.30 (1.0 = 2^30). Both values have an error of at most 2^-24.

The iterations are done one per cycle on one stage, and a new angle enters every 16 cycles. The
correction runs on a separate stage. It multiplies the residual by 2 pi with shifts and adds, which
gives r in radians, and forms r c and r s on one multiplier with two pipeline stages (the product
as a carry-save pair, then its sum). Requests wait in a queue of eight, served in arrival order, and
results leave in that order as a one-cycle ``res_valid`` with axis, pair, sine and cosine. A request
accepted into an empty, idle CORDIC has ``res_valid`` high in the 24th cycle after the cycle of
acceptance, and eight requests accepted back to back are all out within 24 + 7 x 16 = 136 cycles of
the first acceptance.

``req_ready`` is low while the queue holds eight requests, while ``pm.en_cordic`` is low and in the
cycle after reset. ``pm.cordic_busy`` is high while a request is queued or in progress and in the
cycle of each ``res_valid``, so a result is out before the power manager can stop the clock.

Reset
-----

A core reset clears every count, flag, counter, speed, pending division and pending request of
``sid_angle``, and the queue and pipeline of ``sid_cordic``. Requests in flight are lost, and the
scheduler must not wait for their results. After reset the unit computes the increment of every
axis before it tracks counts (READY rises at most about 250 cycles after reset). The CORDIC accepts
requests from the second cycle after reset.
