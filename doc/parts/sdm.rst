Sigma-delta demodulator bank
============================

The bank serves sixteen sigma-delta channels, four per axis. Channel c of axis n uses pin index
4n + c, and channel 3 of every axis measures the DC-link voltage. One divider on ``clk_i`` produces the
modulator clock for all sixteen ``sd_clk_o`` pins. Each channel captures its bit stream at a programmed
delay after the divider's internal rising edge and feeds the bit, as 1 or 0, to two filters: a sinc3
data filter whose decimation is locked to the axis's sample events, and a fast sinc comparator filter
with high and low thresholds. The bank also detects stuck bit streams and a missing modulator clock.

The divider, the pins, the synchronizers, the bit capture, the decimation control and the fault
detectors run on ``clk_i``. The filter arithmetic of axis n runs on the gated axis clock
``clk_axis_i[n]``. Every flag that reaches protection (threshold flags, stuck bit, missing clock, lock
fault) is a ``clk_i`` register.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - function
   * - clk_i
     - in
     - 1
     - 400 MHz clock
   * - rst_ni
     - in
     - 1
     - core reset, synchronous, active low
   * - clk_axis_i
     - in
     - 4
     - axis clocks, ``clk_i`` gated by ``pm.en_axis[n]`` through the clock-gate wrapper; the filters
       of axis n run on bit n, and the bank feeds them only in cycles whose enable is high
   * - sd_clk_o
     - out
     - 16
     - modulator clock of channel 4n + c, a register output
   * - sd_clk_ret_i
     - in
     - 4
     - returned modulator clock of axis n, asynchronous
   * - sd_data_i
     - in
     - 16
     - bit stream of channel 4n + c, asynchronous
   * - cfg
     - modport sdm
     - \-
     - ``sdm_div``, ``axis_enable``, ``ch_enable``, CFG words 0 to 15 of each axis in; STATUS words 0
       to 15 and ``evt_lock_lost`` out
   * - pm
     - modport unit
     - \-
     - ``en_axis`` (axis domain enable) in
   * - events
     - modport bank
     - \-
     - ``sample_event`` in
   * - sample
     - modport bank
     - \-
     - ``valid``, ``data``, ``settled``, ``fault`` out
   * - comp
     - modport bank
     - \-
     - ``valid``, ``value``, ``over_high``, ``under_low``, ``current_pos``, ``current_neg`` out
   * - fault
     - modport sdm
     - \-
     - ``stuck``, ``clk_missing``, ``lock_fault`` out, levels per axis

Timing below counts ``clk_i`` cycles. A register written at the end of cycle t shows its new value in
cycle t + 1, and an input "sampled at the end of cycle t" is the value a flop takes at the clock edge
that ends cycle t.

Modulator clock
---------------

The divider counter K counts 0, 1, ..., D - 1 and wraps to 0. D is the active divider. In the last
cycle of every modulator period (K = D - 1) and in every cycle of core reset, D for the next period is
taken from ``cfg.sdm_div`` (REG_SDM_DIV), clamped to 16..40. The counter resets to 0, so the first
cycle after reset has K = 0. A cycle with K = 0 is a tick, the internal rising edge. Let H = floor(D / 2).

Pin i of axis n, channel c has a gate register G, written at the end of every cycle with K >= H with
the channel's enable E = ``axis_enable[n]`` and ``ch_enable[n][c]`` and ``pm.en_axis[n]``. G resets
to 0. The pin is the register

  sd_clk_o[i] in cycle t + 1 = (K(t) < H) and G(t).

The pin is therefore high in the cycles with K = 1 to H and low for the other D - H cycles, it rises at
the clock edge that ends a tick, and it is only switched on or off during its low phase, so a channel
that is enabled or disabled never shows a shortened pulse. The channel is active in a cycle when E and
G are both 1. Its filters and detectors run only while it is active.

An axis runs while ``axis_enable[n]`` and ``pm.en_axis[n]`` are both high. The axis is therefore
stopped while disabled, while parked and in the cycle before its domain enable rises.

Bit capture
-----------

Each channel has a capture delay S, taken from its DELAY field, together with D, in the last cycle of
every modulator period and during reset. S is clamped to D - 1 of the new D taken in the same cycle, so
a smaller divider never leaves a delay that the counter does not reach. In the cycle t with K = S the
channel captures the output of its two-flop synchronizer, which is ``sd_data_i[i]`` sampled at the end
of cycle t - 2. This is the bit b(p) of modulator period p (the period that starts with tick T(p)). It
enters both filters at the next tick, T(p + 1).

If the modulator changes its output just after the clock edge at which ``sd_clk_o`` rises (the edge
that ends T(p)), a delay S of 3 or more captures that new bit in period p, and S - 3 cycles are left for
external delay. Delays of 0 to 2 capture the bit of the previous pulse.

Strobes and filter input
------------------------

Every tick of a running axis is a strobe of that axis. All four channels of an axis take their bits at
the same strobe.

* The first strobe after an axis starts running is its start strobe. It clears both filters of every
  channel, sets the decimation and comparator counters to zero, takes OSR, comparator order and
  comparator OSR from the CFG words and enters no bit.
* At a later strobe, a channel that is active but has not been active without a break since the
  previous strobe of its axis is cleared and its bit is dropped (its clear strobe). A decimation at a
  channel's clear strobe gives raw = 0 for that channel and leaves its comb registers at zero.
* At every other strobe each active channel enters its bit b(p) of the period just ended. The bits of
  inactive channels are ignored.

A cleared filter has every integrator and comb register at zero. The samples x(0), x(1), ... of a
channel are the bits it entered since its last clear, in order.

Data filter
-----------

The data filter is a third-order CIC with decimation ratio R (the OSR, 16 to 256) and 25-bit registers.
All arithmetic is modulo 2^25. At each sample m:

  I1(m) = I1(m-1) + x(m), I2(m) = I2(m-1) + I1(m), I3(m) = I3(m-1) + I2(m)

with zero before the first sample. At a decimation at sample m, with the comb registers A1, A2, A3
holding their values from the previous decimation (zero after a clear):

  c1 = I3(m) - A1, c2 = c1 - A2, raw = c2 - A3, then A1 = I3(m), A2 = c1, A3 = c2.

The output is data = raw - floor(R^3 / 2), read as a 25-bit two's complement number, where R is the OSR
that was in effect for the interval ending at this decimation.

When the last three decimation intervals were all exactly R samples, raw equals the sinc3 response to
the last 3R - 2 samples. With h = boxcar(R) convolved with itself twice (length 3R - 2, sum R^3),

  raw = y(m), y = scipy.signal.lfilter(h, 1, x),

with zero initial state from the channel's clear. The output spans 0 to R^3 (2^24 at OSR 256), so it
never wraps, and data spans -floor(R^3 / 2) to R^3 - floor(R^3 / 2). While the intervals are irregular
(after a restart) the recurrences above still define the output exactly.

Decimation and lock
-------------------

The decimation counter Q of an axis counts samples since the last decimation. At every strobe but
the start strobe Q advances by one, whether or not a channel is active, and the strobe is at its
boundary when this makes Q equal to R.

A ``sample_event[n]`` pulse forces a decimation at the first strobe in the same cycle as the event or
after it. An event sets a pending flag, and the strobe that finds the pending flag or an event in its own
cycle takes the forced decimation and clears the flag. Two events before one strobe give one forced
decimation. The pending flag is cleared while the axis is stopped, and the start strobe does not take
it, so an event up to and including the start strobe forces the decimation at the next strobe.

A decimation happens at a strobe at its boundary or with a forced decimation, and Q returns to zero.
Between events the filter therefore keeps decimating every R samples, and only forced decimations are
output on the sample interface.

A forced decimation at its boundary finds the axis locked. A forced decimation off its boundary restarts
the counter there: the decimation is computed, Q returns to zero, and the axis is unlocked. This is a
lock loss, with these effects:

* ``cfg.evt_lock_lost[n]`` is high for one cycle, the cycle after the strobe;
* the run of consecutive lock losses (LOSS_RUN) and the loss counter (LOSSES) count up, saturating;
* every channel's settling count restarts (see settling).

A forced decimation at its boundary sets LOSS_RUN to zero. The first forced decimation after the axis's
start strobe only aligns the counter: off its boundary it restarts the counter like a lock loss, but
raises no event and counts no loss. LOSS_RUN is zero while the axis is stopped.

``fault.lock_fault[n]`` is a register. It is high in cycle t + 1 when in cycle t the axis runs,
LOCK_LIMIT is not zero and LOSS_RUN (after the update of cycle t) is at least LOCK_LIMIT. A change of
LOCK_LIMIT therefore acts from the next cycle and does not wait for a strobe.

Lock holds when the interval between sample events is a whole number of R x D clock cycles, because every
event then finds the same position within the modulator period and the same count. Event intervals are
2 x PERIOD cycles when sampling at one vertex, PERIOD at both vertices and PERIOD / 2 at four points per
period, with PERIOD = 400e6 / (2 f) for a carrier f. The table lists every divider that allows lock and
the OSR values that go with it.

.. list-table::
   :header-rows: 1

   * - carrier
     - sampling
     - interval
     - divider: OSR
   * - 20 kHz
     - one vertex
     - 20000
     - 16: 25, 50, 125, 250. 20: 20, 25, 40, 50, 100, 125, 200, 250. 25: 16, 20, 25, 32, 40, 50, 80,
       100, 160, 200. 32: 25, 125. 40: 20, 25, 50, 100, 125, 250
   * - 20 kHz
     - both vertices
     - 10000
     - 16: 25, 125. 20: 20, 25, 50, 100, 125, 250. 25: 16, 20, 25, 40, 50, 80, 100, 200. 40: 25, 50,
       125, 250
   * - 20 kHz
     - four per period
     - 5000
     - 20: 25, 50, 125, 250. 25: 20, 25, 40, 50, 100, 200. 40: 25, 125
   * - 100 kHz
     - one vertex
     - 4000
     - 16: 25, 50, 125, 250. 20: 20, 25, 40, 50, 100, 200. 25: 16, 20, 32, 40, 80, 160. 32: 25, 125.
       40: 20, 25, 50, 100
   * - 100 kHz
     - both vertices
     - 2000
     - 16: 25, 125. 20: 20, 25, 50, 100. 25: 16, 20, 40, 80. 40: 25, 50
   * - 100 kHz
     - four per period
     - 1000
     - 20: 25, 50. 25: 20, 40. 40: 25
   * - 200 kHz
     - one vertex
     - 2000
     - 16: 25, 125. 20: 20, 25, 50, 100. 25: 16, 20, 40, 80. 40: 25, 50
   * - 200 kHz
     - both vertices
     - 1000
     - 20: 25, 50. 25: 20, 40. 40: 25
   * - 200 kHz
     - four per period
     - 500
     - 20: 25. 25: 20

Settling
--------

A channel's settling count F is the number of samples it has entered since its last restart point. The
restart points are its clear strobe, and every decimation of its axis that restarted the counter off its
boundary or changed the OSR. The sample entered at a restarting decimation belongs to the interval before
it and is not counted.

At a forced decimation, ``settled[n][c]`` is 1 when the channel is active, the decimation was at its
boundary, and F (including the sample of this strobe) is at least 3R. When it is 1 the output is the
exact sinc3 value given above. A new channel, a lock loss or an OSR change therefore reads unsettled for
three full decimations.

Sample interface
----------------

For a forced decimation at strobe T, ``sample.valid[n]`` is high in cycle T + 7. In that cycle
``data[n][c]`` and ``settled[n][c]`` hold the decimation's result, and they keep it until the next valid.
A channel that was not active at strobe T reads data 0 at that valid. ``settled`` of a channel that
stops being active goes low in the next cycle. The latency from a sample event in cycle t is T - t + 7
cycles, T - t being 0 to D - 1.

``data[n][c]`` reads zero while the channel is inactive. When the channel becomes active again (after a
channel disable, an axis stop, park or core reset) it reads zero from its first active cycle until the
next valid of its axis, so a value from before the stop is never shown. SDM_DATA follows ``data``.

``sample.fault[n][c]`` is the live level stuck[c] or clk_missing[n] of the axis.

When an axis stops, its decimations in flight are dropped, so no valid of the sample or comparator
interface follows the stop.

Comparator filter
-----------------

The comparator filter has the same structure with order N (1 to 3), decimation ratio Rc (8 to 32) and
16-bit registers (modulo 2^16): N integrators and N comb stages, fed with the same samples. Its
counter, one per axis, starts at zero at a comparator restart and decimates every Rc samples, never
forced by events, so each output is

  value = y(m) - floor(Rc^N / 2), y = lfilter(h, 1, x),

with h the boxcar of length Rc convolved to order N and x the channel's comparator samples since its
last comparator clear. The value spans -16384 to 16384 at order 3 and OSR 32.

A comparator restart clears the comparator part of every channel of the axis and its counter and drops
the bit of that strobe. It happens at the start strobe and at the first strobe at which the CFG word's
comparator order or OSR, after clamping, differs from the setting in use; the new setting is taken
there. A clear strobe of a channel clears both of its filters.

For a comparator decimation at strobe T, the comparator outputs are registered at the end of cycle
T + 6 and seen in cycle T + 7:

* ``value[n][c]``: the filter output, held until the next comparator decimation, or 0 for a channel that
  was not active at strobe T;
* ``over_high[n][c]``: value > HIGH of the channel; ``under_low[n][c]``: value < LOW;
* ``current_pos[n][k]``: value > DEADBAND; ``current_neg[n][k]``: value < -DEADBAND, for the phase
  channels k = 0 to 2;
* ``valid[n]``: high for that cycle when, at strobe T, at least one channel was active and every
  active channel was ready. Activity and readiness are those of strobe T; a channel that starts or stops
  between T and T + 7 does not change ``valid``.

A channel is ready at a comparator decimation when at least N x Rc samples have entered its comparator
filter since its last comparator clear, counting the sample of this strobe. The flags and signs of a
channel that is not ready are written low, so a restart or a change of the comparator setting never
raises a spurious flag. Between decimations the flags hold. In the cycle after a channel stops being
active, and in the cycle after a comparator restart, its flags and signs are low.

``value[n][c]`` reads zero while the channel is inactive. It also reads zero from the channel's first
active cycle after a stop, and from the cycle after a comparator restart (a restart at strobe T gives
zero in cycle T + 1, together with the flags), until the next comparator output. The value is not held
across a restart, because the old setting's full scale (Rc^N) differs from the new one. SDM_COMP
follows ``value``.

The flags are registered in the same clock edge as the value they are computed from, so a flag rises in
the same cycle as the value that crosses its threshold.

Stuck bit and missing clock
---------------------------

Each active channel counts equal captured bits in U. At a capture, U becomes zero when the bit differs
from the previously captured bit or is the first capture since the channel became active, and otherwise
counts up (saturating at 65535). U is zero while the channel is inactive. The channel's stuck flag, a
register, is high in cycle t + 1 when in cycle t the channel is active, STUCK_LIMIT is not zero and U
(after the update of cycle t) is at least STUCK_LIMIT. A stuck channel has therefore captured
STUCK_LIMIT + 1 equal bits in a row. ``fault.stuck[n]`` is the OR over the axis's channels.

``sd_clk_ret_i[n]`` passes through a two-flop synchronizer and one more register. When it is sampled
low at the end of cycle t - 1 and high at the end of cycle t, a rising edge is seen in cycle t + 2. The
axis counts ticks since the last seen edge in M. M becomes zero on a seen edge or while no channel of the
axis is active, and otherwise counts up at each tick (saturating at 255). ``fault.clk_missing[n]``, a
register, is high in cycle t + 1 when in cycle t a channel of the axis is active, CLK_LIMIT is not zero
and M (after the update) is greater than CLK_LIMIT. A returned clock that follows ``sd_clk_o`` with less
than one modulator period of delay keeps M at 1 or below, so a CLK_LIMIT of 1 is the tightest setting.

Configuration words
-------------------

Each axis has these CFG words. Unlisted bits and words 8 to 15 are reserved. A value outside a field's
range is clamped as given. Every word resets to 0.

.. list-table::
   :header-rows: 1

   * - word
     - name
     - bits
     - field
   * - 0
     - SDM_FILTER
     - [8:0]
     - OSR, data filter decimation ratio, clamped to 16..256
   * -
     -
     - [17:16]
     - CMP_ORDER, comparator order 1 to 3; 0 selects 1
   * -
     -
     - [29:24]
     - CMP_OSR, comparator decimation ratio, clamped to 8..32
   * - 1
     - SDM_DELAY
     - [5:0], [13:8], [21:16], [29:24]
     - DELAY of channels 0, 1, 2, 3: capture delay S in cycles, clamped to D - 1
   * - 2
     - SDM_LIMIT
     - [7:0]
     - CLK_LIMIT, missing-clock limit in modulator periods; 0 disables the check
   * -
     -
     - [15:8]
     - LOCK_LIMIT, consecutive lock losses that make a lock fault; 0 disables the fault
   * -
     -
     - [31:16]
     - STUCK_LIMIT, equal bits after a change that make a stuck bit; 0 disables the check
   * - 3
     - SDM_BAND
     - [14:0]
     - DEADBAND of the current signs, in comparator value units
   * - 4 + c
     - SDM_THRESHOLD c
     - [15:0]
     - HIGH threshold of channel c, signed
   * -
     -
     - [31:16]
     - LOW threshold of channel c, signed

The divider is global, in REG_SDM_DIV [5:0], and clamped to 16..40 (25 to 10 MHz).

Status words
------------

Each axis has these STATUS words. Unlisted bits and words 3 and 12 to 15 read zero.

From the cycle after the first clock edge of a core reset, SDM_SETTING reads OSR 16, comparator order 1,
comparator OSR 8 and the divider, and every other bit reads zero. After the reset each bit stays zero
until its own condition sets it: LOCKED until the first forced decimation at its boundary, SETTLED
until the first valid with the channel settled, READY until the first comparator decimation at which
the channel is ready (N x Rc samples after the start strobe, whether or not sample events arrive), and
LOSS_RUN and LOSSES until the first lock loss. RUNNING, ACTIVE, STUCK and CLK_MISSING follow the
enables and the fault detectors, and the host clears every axis enable in a core reset. Before the first
sample event of an axis, LOCKED, SETTLED, LOCK_FAULT and LOSS_RUN therefore read zero.

.. list-table::
   :header-rows: 1

   * - word
     - name
     - bits
     - field
   * - 0
     - SDM_STATE
     - [3:0]
     - SETTLED, ``sample.settled`` per channel
   * -
     -
     - [7:4]
     - ACTIVE, channel active per channel
   * -
     -
     - [11:8]
     - STUCK, stuck flag per channel
   * -
     -
     - [15:12]
     - READY, comparator ready per channel at its last decimation
   * -
     -
     - [16]
     - RUNNING, the axis runs
   * -
     -
     - [17]
     - LOCKED, the last forced decimation was at its boundary (0 after core reset, cleared while the
       axis is stopped)
   * -
     -
     - [18]
     - LOCK_FAULT, as ``fault.lock_fault``
   * -
     -
     - [19]
     - CLK_MISSING, as ``fault.clk_missing``
   * -
     -
     - [31:24]
     - LOSS_RUN, consecutive lock losses, saturating at 255, cleared while the axis is stopped
   * - 1
     - SDM_SETTING
     - [8:0]
     - OSR in use
   * -
     -
     - [13:12]
     - comparator order in use
   * -
     -
     - [21:16]
     - comparator OSR in use
   * -
     -
     - [29:24]
     - divider D in use
   * - 2
     - SDM_LOSSES
     - [15:0]
     - LOSSES, lock losses since the start strobe, saturating at 65535
   * - 4 + c
     - SDM_DATA c
     - [31:0]
     - last ``sample.data`` of channel c, sign-extended
   * - 8 + c
     - SDM_COMP c
     - [31:0]
     - last comparator value of channel c, sign-extended

Reset
-----

A core reset (``rst_ni`` low) returns every register of the bank to its reset state, takes the divider
and delays as described above, holds every ``sd_clk_o`` low, and leaves every axis stopped with cleared
filters. The power manager keeps the axis clocks running during reset, so the filter registers are reset
too. The bank leaves reset with K = 0 in the first cycle. The host clears every axis enable in a core reset, so no axis
runs until software enables it again.

Changes while running
---------------------

Every setting may change at any time. The channel then ends settled and locked, provided the new
settings satisfy the lock rule, and no comparator flag rises from the change itself. One change of the
divider, OSR, carrier period or sample mode costs at most one lock loss, so a LOCK_LIMIT of 2 or more
raises no lock fault for it.

.. list-table::
   :header-rows: 1

   * - change
     - effect
   * - divider
     - taken at the end of the current modulator period, so every pin finishes its pulse. The bits
       continue without a gap. The next event normally finds the counter off its boundary and restarts
       it, and the channels settle 3R samples later.
   * - capture delay
     - taken with the divider at the end of the current modulator period
   * - OSR
     - taken at the next decimation of the axis (forced or not) at which the clamped field differs from
       the R in use. The output of that decimation still uses the old R. The channels restart their
       settling count there, and the next event restarts the counter unless it is at the new boundary.
   * - comparator order or OSR
     - comparator restart at the next strobe. The values read zero until the next comparator
       decimation, and the flags stay low until the channels are ready again
   * - thresholds, dead band
     - used from the next comparator output
   * - limits
     - used from the next cycle
   * - carrier period or sample mode
     - seen as a change of the event interval; the next event normally restarts the counter
   * - channel enable
     - the channel starts at the first strobe at which it is active, with a clear strobe. Its data and
       comparator value read zero from its first active cycle until its first output. It stops at
       once, and its pin finishes the current pulse and stays low from the next low phase.
   * - axis enable, park
     - the axis stops at once; when it runs again, its start strobe clears every filter

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - sample event and strobe in the same cycle
     - the decimation is forced at this strobe
   * - two events before one strobe
     - one forced decimation and one valid
   * - event at or before the start strobe
     - the decimation is forced at the next strobe, which aligns the counter
   * - forced decimation and an OSR change
     - the decimation uses the old R; the new R starts after it
   * - forced decimation at the boundary and a comparator decimation
     - both happen; the interfaces are independent
   * - returned clock edge and tick in the same cycle
     - the edge wins and M becomes zero
