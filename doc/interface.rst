====================================
Siderite-FOC interface specification
====================================

Siderite-FOC closes the current loops of four permanent-magnet motors. Each axis n (0 to 3) owns four
sigma-delta channels 4n to 4n+3 (phase currents a, b and c on channels 4n to 4n+2, the DC-link voltage
on channel 4n+3), an encoder and three Hall inputs, three driver-fault inputs and six gate outputs.
One datapath computes the control laws of all four axes, one job per sample event, scheduled by
deadline. This document specifies what is seen at the ports and registers of ``sid_foc_top``. Each
unit's section gives its register fields, its timing and the outcome wherever requests meet on one
address or resource.

Block ports
===========

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - width
     - function
   * - ``clk_i``
     - in
     - 1
     - clock, 400 MHz; every register of the block runs on it or on a gated copy of it
   * - ``rst_ni``
     - in
     - 1
     - core reset, synchronous, active low
   * - ``presetn_i``
     - in
     - 1
     - host reset, synchronous, active low
   * - ``paddr_i``
     - in
     - 14
     - APB4 byte address
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1 each
     - APB4 control
   * - ``pwdata_i``
     - in
     - 32
     - APB4 write data
   * - ``pstrb_i``
     - in
     - 4
     - APB4 write strobes
   * - ``pprot_i``
     - in
     - 3
     - APB4 protection, accepted and ignored
   * - ``prdata_o``
     - out
     - 32
     - APB4 read data, registered, zero outside the last cycle of a successful read
   * - ``pready_o``
     - out
     - 1
     - APB4 ready, registered, high only in the last cycle of a transfer
   * - ``pslverr_o``
     - out
     - 1
     - APB4 error, registered, high only in the last cycle of a refused transfer
   * - ``sd_clk_o``
     - out
     - 16
     - modulator clock of channel c, held low while the channel is disabled
   * - ``sd_clk_ret_i``
     - in
     - 4
     - modulator clock returned by axis n's modulators, asynchronous
   * - ``sd_data_i``
     - in
     - 16
     - modulator bit stream of channel c, asynchronous
   * - ``enc_a_i``, ``enc_b_i``, ``enc_z_i``
     - in
     - 4 each
     - encoder of axis n, asynchronous
   * - ``hall_i``
     - in
     - 12
     - Hall inputs of axis n on bits 3n to 3n+2, asynchronous
   * - ``drv_fault_ni``
     - in
     - 12
     - driver fault of axis n, leg k on bit 3n+k, active low, asynchronous
   * - ``gate_o``
     - out
     - 24
     - axis n, leg k: bit 6n+2k high side, bit 6n+2k+1 low side, registered
   * - ``irq_o``
     - out
     - 5
     - bit n interrupt of axis n, bit 4 block events, registered, active high
   * - ``res_exc_o``
     - out
     - 1
     - resolver excitation bit stream, registered (see Resolver interface)
   * - ``res_exc_en_o``
     - out
     - 1
     - resolver excitation amplifier enable, registered

Asynchronous inputs pass a two-flop synchronizer, so they are seen two cycles after they settle.
Legs are numbered a, b, c as k = 0, 1, 2.

Inside ``sid_foc_top`` the units are joined by one instance of each interface, which a testbench may
observe by its hierarchical name: ``cfg`` (``sid_cfg_if``), ``sample``, ``comp``, ``events``,
``angle``, ``job``, ``vref``, ``sw`` (``sid_switch_if``), ``gate``, ``trip``, ``fault``, ``rec``
(``sid_record_if``), ``pm``, ``cap_bus`` and ``res`` (``sid_res_if``).

Clocks, resets and power domains
================================

There is one clock. The modulator clocks are divided from it and the bit streams are sampled on it, so
the block has no second clock domain. The datapath, the CORDIC, the filters of each axis, the modulator
and hysteresis path of each axis, the resolver unit and the capture buffer run on gated copies of
``clk_i``, one clock gate each, whose enables come from
the power manager. Protection, the gate stage, the encoder tracking, the scheduler, the power manager
and the host registers are never gated.

Both resets are synchronous. ``rst_ni`` resets every unit but the host interface and ``presetn_i``
resets the host interface alone. While either reset is asserted every clock gate is enabled, so every
register sees the reset. What each reset does to the registers is given in the host section, and
what it does to a unit's state in the unit's section. After a core reset every axis is disabled and
has a reset cause latched in protection, so no gate turns on until software has enabled the axis,
committed a parameter set and re-armed it.

The host's response leaves from registers: ``prdata_o``, ``pready_o`` and ``pslverr_o`` are flop
outputs, and no combinational path runs from an input port to an output port.

Number formats
==============

Currents, voltages and references at the registers are Q1.15 per unit (``0x7FFF`` is just below
1.0). Angles are unsigned 32-bit fractions of an electrical turn. Coefficients are a signed 18-bit
mantissa in bits [17:0] with a signed 6-bit exponent in bits [29:24], of value mant x 2^(exp - 17).

Host interface and register map
===============================

The host interface is an APB4 slave with a 14-bit byte address and 32-bit data. It holds the
register file: global control, and per axis the control register, the command register, the current
references, interrupt state, the direct configuration words, and the shadow and active parameter sets.
Live status comes from the units and is read through the same map.

APB transfers
-------------

The host takes a transfer in one cycle, its decision cycle, and answers in the next cycle from
registers loaded at the end of the decision cycle. PREADY is high in exactly that answer cycle, which
ends the transfer, and PSLVERR and PRDATA are valid with it and zero in every other cycle. A write
takes effect at the clock edge that ends its decision cycle.

For a register access the decision cycle is the setup cycle (PSEL high, PENABLE low), so the transfer
completes with no wait state: PREADY is high in the first access-phase cycle. The decode, the refusal
checks below and the read data are taken in the setup cycle. A read therefore returns the register
value of its setup cycle, also in back-to-back transfers where PSEL stays high, and a read whose setup
cycle follows a write sees the new value.

A read of the capture window is checked in its setup cycle like a register access. It is then
requested from the capture buffer in the first cycle r, from the setup cycle on, in which the capture
buffer is not busy (``cap_bus.busy`` low) and neither reset is asserted. The capture buffer is busy at
a setup cycle only while it still answers a read dropped by a host reset, so r is normally the setup
cycle. The decision cycle is the cycle in which the capture buffer answers: PREADY is low up to r+2
and high in r+3, or high in r+4 when a record was taken in cycle r (see the capture buffer).

PPROT is accepted and ignored. PSTRB selects the bytes written to a read-write register; bytes whose
strobe is low keep their value, and a write with PSTRB zero changes nothing but completes normally.
For write-one-to-clear and command registers only the strobed bytes act.

A transfer answers PSLVERR in these cases, and then a write changes nothing and a read returns zero:

* the address is not mapped, or PADDR[1:0] is not zero;
* a write to a read-only register or block;
* a write to a shadow parameter word of an axis whose commit is pending in the setup cycle;
* an access that needs the core (marked *core* below) while ``rst_ni`` is asserted in the setup cycle;
* a read of the capture window that the capture buffer refuses, or during which the core is reset
  (see Resets).

Every check but the last is made in the setup cycle, so these transfers complete with no wait state,
window reads included. Reserved bits of every register read as zero and ignore writes.

Resets
------

``presetn_i`` resets the host alone: every register below returns to its reset value, every pending
commit is dropped and the interrupt state is cleared. The axis enables go low, so every axis goes to
all-off through the normal path. ``rst_ni`` resets the core. It clears every ``AX_CTRL.ENABLE`` bit
and every pending commit, so an axis drives no gate after a core reset until software enables it and
re-arms it. Protection leaves a core reset with its reset cause latched on every axis, so
AX_IRQ_STATUS.TRIP of every axis reads 1 after a core reset. The active parameter set is a host
register and is kept, so a new commit is not needed for the PI law. Other host registers keep their
values across a core reset.

A transfer sees a reset only in the cycles named below, counted from its setup cycle t. A reset that
ends before the setup cycle, or is asserted only after the answer cycle, does not touch it.

.. list-table::
   :header-rows: 1

   * - reset asserted in
     - outcome of the transfer
   * - the setup cycle, ``rst_ni``
     - an access marked *core* answers PSLVERR in t+1 and writes nothing, and a window read is not
       requested from the capture buffer; any other access completes normally
   * - the answer cycle t+1 of a register access, ``rst_ni``
     - none: a read returns the value of the setup cycle, and a write has taken effect at the end of
       the setup cycle. The core reset then acts as after any write: it clears AX_CTRL.ENABLE and
       AX_CMD.COMMIT, and the pulses of AX_CMD.REARM, GLB_CMD and CAP_CTRL.ARM, which fall in t+1,
       are lost
   * - a cycle from t+1 to the capture buffer's answer of a window read, ``rst_ni``
     - the first such cycle becomes the decision cycle: the read completes in the next cycle with
       PSLVERR and PRDATA zero
   * - the setup cycle, ``presetn_i``
     - the transfer is not taken in its setup cycle and PREADY stays low. The decision cycle is the
       first access-phase cycle with ``presetn_i`` deasserted, so a register access completes one
       cycle after the reset ends, against the values of that cycle: host registers read their reset
       values and *core* words the live state of their unit, which a host reset does not touch. A
       window read is requested from that cycle on, as above
   * - the answer cycle, ``presetn_i``
     - none: the transfer completes with the response of its decision cycle. A write has taken effect
       and the host reset then clears it like every other host register
   * - a cycle from t+1 to the capture buffer's answer of a window read, ``presetn_i``
     - the read is dropped and PREADY stays low. The capture buffer still answers it and the host
       ignores that answer. A transfer still held in its access phase is taken again in the first
       cycle with ``presetn_i`` deasserted and requested as above; a new transfer is taken in its
       setup cycle as usual. Either is requested only once the dropped read has been answered

PREADY is low in every cycle that follows a cycle with ``presetn_i`` asserted, so a transfer never
ends in the cycle after a host reset cycle. ``rst_ni`` has no effect on PREADY of a register access.

A transfer whose setup cycle is the first cycle after a reset sees the state left by the reset. After
a core reset every *core* word reads the reset state of its unit and CAP_STATUS reads zero, an ARM
write is taken, and a window read answers PSLVERR after its normal wait, because no slot has been
written since an ARM. After a host reset the host registers read their reset values. A transfer
whose setup cycle is the last cycle of a core reset answers PSLVERR for a *core* access, although
its answer cycle is outside the reset.

Global registers
----------------

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ID
     - RO
     - 0x51D00100
     - block identifier
   * - 0x004
     - GLB_CTRL
     - RW
     - 0
     - [0] PARK, park request (the power manager enters park while it is set)
   * - 0x008
     - GLB_CMD
     - WO, core
     - 0
     - [0] RESTART, restart every carrier at its phase offset; [1] CAP_TRIGGER, software capture
       trigger. Writing 1 gives a one-cycle pulse; reads return 0.
   * - 0x00C
     - SDM_DIV
     - RW
     - 20
     - [5:0] modulator clock divider, see the sigma-delta bank
   * - 0x010
     - GLB_STATUS
     - RO, core
     - \-
     - power manager status, see the power manager
   * - 0x014
     - GLB_IRQ_STATUS
     - W1C
     - 0
     - [0] CAP_TRIGGERED, set when a triggered capture stops (the ring freezes); [1] PARKED;
       [2] RES_FAULT, a resolver check failed; [3] RES_VALID, a resolver's VALID changed
   * - 0x018
     - GLB_IRQ_ENABLE
     - RW
     - 0
     - same bits as GLB_IRQ_STATUS
   * - 0x020
     - CAP_CTRL
     - RW, core
     - 0
     - [0] ARM, writing 1 arms the capture (one-cycle pulse, reads 0); [1] FAULT_TRIGGER, a trip of a
       selected axis triggers the capture; [15:8] POST_COUNT, records written after the trigger.
       See the capture buffer.
   * - 0x024
     - CAP_STATUS
     - RO, core
     - \-
     - capture status, see the capture buffer
   * - 0x040 + 4i
     - PM_COUNT[i], i = 0..12
     - RO, core
     - \-
     - power manager counters: 0 total cycles, 1 datapath, 2 CORDIC, 3..6 filter domain of axis 0..3,
       7 capture, 8..11 modulator domain of axis 0..3, 12 resolver domain
   * - 0x080 to 0x0DF, 0x800 to 0x9FF
     - RES_*
     - \-
     - \-
     - resolver registers, see Resolver interface

Every other offset below 0x1000 is unmapped.

Axis registers
--------------

Axis n (0 to 3) occupies 0x1000 + 0x400 n to 0x13FF + 0x400 n.

.. list-table::
   :header-rows: 1

   * - offset in axis
     - name
     - access
     - reset
     - fields
   * - 0x000
     - AX_CTRL
     - RW
     - 0
     - [0] ENABLE; [7:4] CH_EN, channel enables; [8] SAFE, safe state (0 all-off, 1 low-side short);
       [9] ANGLE_SRC (0 encoder, 1 Hall); [10] CAPTURE, records of this axis go to the capture buffer;
       [11] LEND, [12] RES_SOURCE, [14:13] LENDER, [15] PAIR, see Resolver interface; [16]
       SENSORLESS, see Sensorless observer. Both sections give the writes that are refused. ENABLE is
       also cleared by a core reset.
   * - 0x004
     - AX_CMD
     - RW, core
     - 0
     - [0] COMMIT: writing 1 requests the shadow set to be applied; reads 1 while the commit is pending.
       [1] REARM: writing 1 re-arms protection (one-cycle pulse); reads 0.
       [2] COEF_VALID, read-only: 1 while the axis's derived coefficients are valid
       (``cfg.coef_valid``, see the scheduler).
   * - 0x008
     - AX_REF
     - RW
     - 0
     - [15:0] d current reference, [31:16] q current reference, Q1.15; both are sampled together
       when a job of the axis is issued
   * - 0x00C
     - AX_IRQ_STATUS
     - W1C
     - 0
     - [0] TRIP, [1] OVERRUN, [2] LOCK_LOST, [3] INDEX, [4] APPLIED, [5] SKIPPED, [6] SL_MODE,
       [7] SL_LOST
   * - 0x010
     - AX_IRQ_ENABLE
     - RW
     - 0
     - same bits as AX_IRQ_STATUS
   * - 0x040 + 4w
     - SL[w], w = 0..15
     - RW (0 to 6), RO, core (8 to 15)
     - 0
     - sensorless block, see Sensorless observer
   * - 0x080 + 4w
     - COEF[w], w = 0..17
     - RO, core
     - \-
     - derived coefficients of the active bank (``cfg.dp_coef``), see the datapath
   * - 0x100 + 4w
     - CFG[w], w = 0..63
     - RW
     - 0
     - direct configuration words, effective at once; fields are given by the unit that owns each
       word (0 to 15 sigma-delta bank, 16 to 23 modulator, 24 to 31 angle, 32 to 39 protection,
       40 to 47 scheduler, 48 to 55 datapath, 56 to 63 reserved)
   * - 0x200 + 4w
     - PRM_SHADOW[w], w = 0..31
     - RW
     - 0
     - shadow parameter set; a write while the commit is pending answers PSLVERR
   * - 0x280 + 4w
     - PRM_ACTIVE[w], w = 0..31
     - RO
     - 0
     - active parameter set, a copy of the shadow set made when the commit was applied
   * - 0x300 + 4w
     - STATUS[w], w = 0..63
     - RO, core
     - \-
     - live status: 0 to 15 sigma-delta bank, 16 to 23 angle, 24 to 31 protection, 32 to 39
       scheduler, 40 to 47 modulator, 48 to 55 datapath, 56 to 63 hysteresis path

Offsets 0x014 to 0x03F and 0x0C8 to 0x0FF of an axis are unmapped. The capture window takes 0x2000 to
0x2FFF (read-only, *core*, see the capture buffer), and every address from 0x3000 up is unmapped.

Parameter sets and commit
-------------------------

Software writes the shadow words of an axis and then writes AX_CMD.COMMIT. The commit stays pending
until the scheduler applies it, normally together with the axis's next job issue (see the scheduler).
In the cycle after the scheduler's apply, every active word takes the shadow value and COMMIT clears.
The active set therefore changes atomically, and a shadow write while the commit is pending is refused
with PSLVERR, so the copied set is exactly the one committed. The shadow words also go to the datapath
(``cfg.prm_shadow``), whose preparation program reads them while the commit is pending. A commit write while a commit is already
pending changes nothing. A commit write whose setup cycle is the cycle of the copy leaves a new
commit pending, of the same shadow set.

The scheduler's apply sets AX_IRQ_STATUS.APPLIED.

Interrupts
----------

Each axis has an interrupt line ``irq_o[n]``, high while any bit of AX_IRQ_STATUS is set with its
enable bit; ``irq_o[4]`` does the same for GLB_IRQ_STATUS and GLB_IRQ_ENABLE. A status bit is set by
its event and cleared by writing 1 to it. When an event meets a clearing write in the write's setup
cycle, the bit stays set. The lines are registered (one cycle after the status bit).

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - shadow write and the apply of its axis's commit
     - the write answers PSLVERR when the commit is pending in its setup cycle, including the cycle of
       the copy
   * - commit write and the copy of an earlier commit
     - the copy happens and the new commit stays pending
   * - interrupt event and write-one-to-clear of the same bit
     - the bit stays set
   * - re-arm and a new trip
     - see protection
   * - core reset and a commit or enable write
     - the core reset wins: the enable and the commit are cleared, also when the reset falls in the
       answer cycle of the write
   * - capture window read and a record write
     - the record is written first and the read waits one cycle, see the capture buffer
   * - capture window read and core reset
     - the read completes with PSLVERR in the cycle after the first cycle with ``rst_ni`` low, counted
       from its setup cycle to the capture buffer's answer

Sigma-delta demodulator bank
============================

The bank serves sixteen sigma-delta channels, four per axis. Channel c of axis n uses pin index
4n + c, and channel 3 of every axis measures the DC-link voltage. One divider on ``clk_i`` produces the
modulator clock for all sixteen ``sd_clk_o`` pins. Each channel captures its bit stream at a programmed
delay after the divider's internal rising edge and feeds the bit, as 1 or 0, to two filters: a sinc3
data filter whose decimation is locked to the axis's sample events, and a fast sinc comparator filter
with high and low thresholds. The bank also detects stuck bit streams and a missing modulator clock.

The divider, the pins, the synchronizers, the bit capture, the decimation control and the fault
detectors run on ``clk_i``. The filter arithmetic of axis n runs on the gated filter domain clock
``clk_filter_i[n]``. Every flag that reaches protection (threshold flags, stuck bit, missing clock, lock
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
   * - clk_filter_i
     - in
     - 4
     - filter domain clocks, ``clk_i`` gated by ``pm.en_filter[n]`` through the clock-gate wrapper;
       the filters of axis n run on bit n, and the bank feeds them only in cycles whose enable is high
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
     - ``sdm_div``, ``axis_enable``, ``ch_enable``, ``lend``, ``res_set``, CFG words 0 to 15 of each
       axis in; STATUS words 0 to 15 and ``evt_lock_lost`` out
   * - pm
     - modport bank
     - \-
     - ``en_filter`` (filter domain enable) in
   * - res
     - modport bank
     - \-
     - ``mark`` in; ``tick``, ``div``, ``valid``, ``data_sin``, ``data_cos``, ``settled``, ``rail``,
       ``channel_fault`` out (see Lent pairs)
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
the channel's enable E = (``axis_enable[n]`` or ``lend[n]``) and ``ch_enable[n][c]`` and
``pm.en_filter[n]``. G resets
to 0. The pin is the register

  sd_clk_o[i] in cycle t + 1 = (K(t) < H) and G(t).

The pin is therefore high in the cycles with K = 1 to H and low for the other D - H cycles, it rises at
the clock edge that ends a tick, and it is only switched on or off during its low phase, so a channel
that is enabled or disabled never shows a shortened pulse. The channel is active in a cycle when E and
G are both 1. Its filters and detectors run only while it is active.

An axis runs while ``axis_enable[n]`` or ``lend[n]`` is high and ``pm.en_filter[n]`` is high. The axis
is therefore stopped while it is neither enabled nor lending, while its filter domain is gated (in
park, unless it lends) and in the cycle before its domain enable rises.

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

For a forced decimation at strobe T, ``sample.valid[n]`` is high in cycle T + 7. The strobe comes
at most D cycles after the sample event, so ``sample.valid`` follows its event by at most D + 7 cycles. In that cycle
``data[n][c]`` and ``settled[n][c]`` hold the decimation's result, and they keep it until the next valid.
A channel that was not active at strobe T reads data 0 at that valid. ``settled`` of a channel that
stops being active goes low in the next cycle. The latency from a sample event in cycle t is T - t + 7
cycles, T - t being 0 to D - 1.

``data[n][c]`` reads zero while the channel is inactive. When the channel becomes active again (after a
channel disable, an axis stop, park or core reset) it reads zero from its first active cycle until the
next valid of its axis, so a value from before the stop is never shown. SDM_DATA follows ``data``.

``sample.fault[n][c]`` is the live level stuck[c] or clk_missing[n] of the axis.

When an axis stops, its decimations in flight are dropped. A valid of the sample or comparator
interface whose output was registered in the last running cycle still comes in the first cycle of the
stop, with the data and values of the inactive channels reading zero, and no valid comes later.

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

Lent pairs
----------

An axis with ``lend[n]`` set (AX_CTRL.LEND) is a lending axis. Its channels are decimated in two
pairs: pair p holds channels 2p (sine) and 2p + 1 (cosine) and serves resolver r = 2n + p. The
strobes, the start strobe, the channel clears, the bit capture, the comparator filters and the
detectors are those of the axis, as described above.

Each pair has its own decimation counter, pending flag, lock state, settling counts, LOSS_RUN, LOSSES
and lock fault, and the rules of Decimation and lock and of Settling apply to each pair on its own.
``res.mark[r]`` takes the place of ``sample_event[n]``, and the OSR is ``cfg.res_set[r]`` [8:0] (the
active RES_SET) clamped to 16..256, taken at the start strobe and at a decimation of the pair at which
the clamped field differs from the R in use. The lock fault of a pair uses the lender's LOCK_LIMIT.
Sample events of a lending axis and marks of a motor axis are ignored.

A forced decimation of pair p at strobe T gives ``res.valid[r]`` in cycle T + 7. With it:

.. list-table::
   :header-rows: 1

   * - signal
     - value
   * - ``data_sin[r]``, ``data_cos[r]``
     - ``data`` of channels 2p and 2p + 1, as on the sample interface
   * - ``settled[r]``
     - ``settled`` of both channels
   * - ``rail[r]``
     - bit 0 sine, bit 1 cosine: the channel was active at T and its raw value was 0 or R^3, R being
       the OSR of the interval ending at T

They hold until the next ``res.valid[r]``, except that a channel that stops being active reads data,
settled and rail zero. ``sample.valid[n]`` of a lending axis never pulses, and ``res.valid`` of the
pairs of a motor axis never pulses. ``sample.data`` and ``sample.settled`` of a lending axis show the
pair results, and ``cfg.evt_lock_lost[n]`` pulses for a lock loss of either pair.

The comparator filters of a lending axis run and give ``comp.valid`` and ``comp.value`` as for a
motor axis, but its threshold flags and current signs are written low, so they are low from the
cycle after the first cycle with ``lend[n]`` high.

The stuck-bit, missing-clock and lock-fault flags of a lending axis are computed as above and routed
by the ``lend[n]`` of the cycle that wrote them. In a cycle that follows a cycle with ``lend[n]``
high, ``fault.stuck[n]``, ``fault.clk_missing[n]`` and ``fault.lock_fault[n]`` are low, and
``res.channel_fault[r]`` is the OR of the stuck flags of channels 2p and 2p + 1, the missing-clock
flag of the axis and the lock fault of pair p. In a cycle that follows a cycle with ``lend[n]`` low,
``channel_fault`` of both pairs is low. ``sample.fault`` keeps the live channel levels.

``res.tick`` is high in every cycle with K = 0, and ``res.div`` is the divider D in use. LEND changes
only while the axis is stopped, because the host refuses the change while ENABLE is set, so every
lending period begins with a start strobe.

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

Each axis has these STATUS words. Unlisted bits and words 12 to 15 read zero, and word 3 reads zero
unless the axis lends. For a lending axis, LOCKED, LOCK_FAULT, LOSS_RUN, the OSR in use of
SDM_SETTING and LOSSES [15:0] are those of pair 0, and SDM_PAIR and LOSSES [31:16] are those of pair 1.
LOCK_FAULT and CLK_MISSING show the detector levels, which then reach ``res.channel_fault`` instead of
``fault``.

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
     - READY, comparator ready per channel at its last decimation, cleared with the flags when the
       channel stops being active or the comparator restarts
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
     - LOCK_FAULT, the lock fault level of the axis (``fault.lock_fault`` of a motor axis)
   * -
     -
     - [19]
     - CLK_MISSING, the missing-clock level (``fault.clk_missing`` of a motor axis)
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
   * -
     -
     - [31:16]
     - LOSSES of pair 1 of a lending axis, zero for a motor axis
   * - 3
     - SDM_PAIR
     - [8:0]
     - OSR in use of pair 1 of a lending axis
   * -
     -
     - [17]
     - LOCKED of pair 1
   * -
     -
     - [18]
     - LOCK_FAULT of pair 1
   * -
     -
     - [31:24]
     - LOSS_RUN of pair 1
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
filters. The power manager keeps the filter clocks running during reset, so the filter registers are reset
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
   * - resolver OSR (RES_SET)
     - taken at the next decimation of the pair at which the clamped field differs, as for the OSR
   * - lending
     - only while the axis is stopped, and the lending axis starts with its start strobe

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
   * - mark and strobe in the same cycle
     - the decimation of the pair is forced at this strobe
   * - sample event on a lending axis
     - ignored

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
     - CFG words 24 to 31, the pwm event delay, RES_SOURCE, the selected resolver and ``res_on``;
       drives STATUS words 16 to 23 and ``evt_index``
   * - ``event``
     - ``sid_event_if.angle``
     - ``sample_event`` and ``job_event`` per axis
   * - ``angle``
     - ``sid_angle_if.angle``
     - requests to the CORDIC, their clock wake ``req_wake`` and ``busy``; ``omega`` and ``valid``
       per axis
   * - ``fault``
     - ``sid_fault_if.angle``
     - ``encoder`` trip cause per axis, a level
   * - ``res``
     - ``sid_res_if.angle``
     - tracking updates, angle-valid and fault levels of the resolvers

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
after a change of CPR or POLE_PAIRS sets the reference. Every later index is checked: the deviation
is the captured position minus the reference, taken modulo CPR into the range -CPR/2 to CPR/2, and
INDEX_DEV takes it. A check passes when the magnitude of the deviation is at most INDEX_TOL and
fails otherwise. A passing check clears the count flag and the illegal flag. A failing check raises
the count flag and counts in INDEX_ERRORS only when INDEX_CHECK is set. Indexes are checked,
INDEX_DEV is updated and a passing check clears the illegal flag whatever the value of INDEX_CHECK.
When INDEX_RESET is set the reference is 0 and each index sets the position to 0 after the check,
which also sets the mechanical angle to zero. A Z pulse that is wider than one state is captured one
count later in reverse than forward, so INDEX_TOL must be at least 1 for such an encoder.

The check takes three cycles after the capture. With Z rising at the pins in cycle t, the index
event pulses and INDEX_POS changes in cycle t + GLITCH + 4, like a count from A and B changing in
cycle t. The check completes in cycle t + GLITCH + 7, in which INDEX_DEV, INDEX_ERRORS and the count
flag change and a passing check clears the flags. The check reads INDEX_TOL and INDEX_CHECK in cycle
t + GLITCH + 6, and a restart of tracking before that cycle drops it. A check covers the illegal
transitions of A and B at the pins up to cycle t only. An illegal transition from cycle t + 1 on
keeps the illegal flag set even when it comes before the check completes. The checks of successive
indexes complete in the order of the indexes.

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
theta takes a new OFFSET one cycle after the write takes effect, that is from the second cycle after
the write's setup cycle. STATUS word THETA follows the position three cycles later, so a change on the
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

and then requests PAIR_PARK at the latest VERTEX and PAIR_OUT at OUT. The one-count limit on the
extrapolation applies to theta and so to VERTEX; OUT is a prediction for the time the new voltage is
applied and leads theta by the capped speed times ADVANCE + L. Theta and omega are the values
present in the cycle of the event. When both events fall in the same cycle (synchronous mode) the
PAIR_PARK request uses the vertex of that sample event.
A core reset sets VERTEX, OUT and the tag of OUT of every axis to zero, so a PAIR_PARK request
made in asynchronous mode before the axis's first sample event uses angle 0.

Both angles are formed on one shared multiplier that takes one angle per cycle, vertices first and
lowest axis first, three cycles from issue to result. An angle is issued in the cycle of its event
when the multiplier is free in that cycle, from the theta and omega present, and otherwise in a
later cycle from the values taken at the event. Requests go to the CORDIC one per cycle on
``req_valid`` and ``req_ready``, lowest axis first and PAIR_PARK before PAIR_OUT within an axis. A
PAIR_PARK request waits while the vertex of the axis is being formed and can be presented in the
cycle after the vertex is written. A request stays valid with the same contents until it is
accepted.

``req_wake`` is high in every cycle in which a request waits to be presented, which is the cycle
before it is presented when ``req_valid`` is low. The power manager enables the CORDIC clock from
the following cycle, so no clock start delays an acceptance. With no other axis active and the
queue not full, each request is accepted in the cycle in which it is first presented, at these
rising edges after the edge that samples the event:

.. list-table::
   :header-rows: 1

   * - events
     - PAIR_PARK
     - PAIR_OUT
   * - ``sample_event`` and ``job_event`` in one cycle (synchronous mode)
     - fourth
     - sixth
   * - ``job_event`` alone (asynchronous mode)
     - second, or the fourth after the edge that samples the latest sample event when that is later
     - fifth

A job event that arrives while the previous request of the same pair has not been presented
replaces it, so an axis never has more than one request of each pair waiting.

``busy`` is high in every cycle in which the unit has work that ends in a CORDIC request: a job event
in that cycle outside park, an output angle waiting for the multiplier or in it, or a request waiting
or presented. A vertex alone ends in no request and does not count, so a vertex formed before park
may be written in its first cycles. While ``parked`` is high, sample and job events start no angle
and no request, and OUT and the angles taken at the events keep their values. The tags of job events
in park still count, as the scheduler's do. The power manager enters park only in a cycle in which
``busy`` is low (see Power manager, Park), so the unit presents no request and raises no
``req_wake`` in park.

Every job event of an axis takes an event tag, the number of job events of the axis since reset
modulo 4, so the first event after reset has tag 0. Both requests made for an event carry its tag on
``req_tag``, and the CORDIC returns it with the result. The scheduler counts the same events and takes
a pair only with the tag of the axis's latest event. A PAIR_OUT angle whose request is presented after
a newer job event keeps the tag of the event it was computed for, so it reaches the scheduler as a
stale pair and is dropped there.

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
set, and changes in the cycle in which a flag changes. The flags are registered. The illegal flag
rises in the cycle after the filtered transition, that is in cycle t + GLITCH + 4 for A and B
changing at the pins in cycle t. The count flag rises when a failing check completes (Index).
The illegal and count flags are cleared by an index whose check passes, or by clearing their enable
bit. The Hall flag follows the filtered code one cycle late.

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
     - a failing check raises the count flag; every index is checked whatever this bit is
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
     - live electrical angle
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
     - failed checks while INDEX_CHECK is set, saturating, cleared by reset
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
results leave in that order as a one-cycle ``res_valid`` with axis, pair, event tag (``res_tag``, the
request's ``req_tag``), sine and cosine. A request accepted into an empty queue while the rotation
stage is free enters that stage in its cycle of acceptance. It has ``res_valid`` high in the 23rd
cycle after the cycle of acceptance, and eight requests accepted back to back into an idle CORDIC
are all out within 23 + 7 x 16 = 135 cycles of the first acceptance.

``req_ready`` is low while the queue holds eight requests, while ``pm.en_cordic`` is low and in the
cycle after reset. ``pm.cordic_busy`` is high while a request is queued or in progress and in the
cycle of each ``res_valid``, so a result is out before the power manager can stop the clock.

Reset
-----

A core reset clears every count, flag, counter, speed, pending division, pending request and event tag
count of ``sid_angle``, and the queue and pipeline of ``sid_cordic``. Requests in flight are lost, and
the scheduler must not wait for their results. After reset the unit computes the increment of every
axis before it tracks counts (READY rises at most about 250 cycles after reset). The CORDIC accepts
requests from the second cycle after reset.

Loop scheduler
==============

The loop scheduler (``sid_sched``) turns carrier events, filter samples and sine and cosine pairs into
jobs for the shared datapath. It holds one job slot per axis, issues the ready slot with the earliest
deadline, runs the preparation of committed parameter sets in the gaps, and decides when a committed
set is applied. It keeps the active coefficient bank of every axis and follows each issued job to the
write of its result into the modulator, where its deadline is judged. It runs on the ungated clock
``clk_i`` and is reset by ``rst_ni``.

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
       ``coef_active``, ``coef_valid``, STATUS words 32 to 39, ``evt_overrun`` and ``evt_skipped``
   * - ``pm``
     - ``sid_pm_if.sched``
     - datapath enable, park stop and parked state; drives ``dp_request``
   * - ``events``
     - ``sid_event_if.sched``
     - ``job_event``, ``job_apply``, ``deadline`` and ``compares_ready`` per axis; drives
       ``apply_next``
   * - ``sample``
     - ``sid_sample_if.sched``
     - filter samples with settled and fault flags
   * - ``angle``
     - ``sid_angle_if.sched``
     - sine and cosine results from the CORDIC with their event tags, electrical speed and angle valid
   * - ``job``
     - ``sid_job_if.sched``
     - issued job; ``busy`` and ``done`` from the datapath
   * - ``vref``
     - ``sid_vref_if.sched``
     - ``valid`` per axis, the write point of a job under a hysteresis law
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
* Sine and cosine pairs. A result with ``angle.res_axis`` equal to n and ``angle.res_tag`` equal to the
  tag of the axis's latest job event is written into slot n as the park pair or the output pair,
  according to ``angle.res_pair``. A result with another tag belongs to an event that has been
  replaced. It is dropped and changes nothing.

The scheduler counts the job events of every axis from reset, whether the axis is enabled or not, in
the same way as the angle unit (see Event angles and CORDIC requests), so the latest event of an axis
has the tag (number of earlier job events) modulo 4. A sample or pair that arrives in the trigger cycle
belongs to the previous event and does not count for the new one. Sample registers take every
delivery and pair registers every pair with the tag of the latest event, but only a triggered slot
counts them.

The slot is complete from the cycle after its last input arrived, and is checked in that cycle. It is
skipped when the coefficients of the axis are not valid (see Preparation, banks and apply), or when
any checked channel of its samples was not settled or was faulted when the samples were delivered.
A complete slot is also skipped when ``angle.valid[n]`` is low. The flag is read in every cycle in
which the slot is complete and not yet picked.
Channel c is checked when it is enabled (``AX_CTRL.CH_EN`` bit c) and bit c of
``SCHED_CTRL.CH_IGNORE`` is clear, with CH_EN and CH_IGNORE as they stand at the delivery. A skip in a cycle with ``angle.valid[n]`` low is a gate skip,
whatever the samples and coefficients, and every other skip is a check skip. A skipped slot is
emptied. A check skip is counted in SCHED_SKIPPED and ``cfg.evt_skipped[n]`` pulses in the following
cycle. A gate skip is counted in SCHED_GATE_SKIPS and gives no pulse. A complete slot that passes the
check is ready.

With every delivery the sample registers also take ``sw.ontime_obs[n]`` and the age of the delivery's
window centre. The window centre of a sample event in cycle e is e - DELAY, where DELAY is bits [15:0]
of CFG word CFG_PWM_FIRST + 1 in cycle e. A delivery belongs to the latest sample event of its axis
before its own cycle. Before the first sample event after a core reset the age is 65535.

Job events of a disabled axis are ignored. A slot is emptied without a count while its axis is disabled
and while ``pm.parked`` is high.

Ordering and issue
------------------

Of the ready slots the one with the earliest absolute deadline is issued, and equal deadlines go to the
lower axis number. Slots are ordered by their slack, the slot's deadline minus the time counter taken
as a signed 18-bit value, so the order holds across a wrap of the time counter for every legal
deadline (1 to 131070 cycles, two periods of the longest carrier) and for a slot up to 131072 cycles
past its deadline. A slot that stays triggered longer is ordered as if its deadline lay ahead, but the
order stays total, so a slot is still picked. A running job is never preempted.

A slot is picked in cycle c when ``pm.en_dp`` is high, ``job.busy`` is low, ``pm.park_stop`` is low,
``job.issue`` is low in cycle c and ``cfg.apply`` is low in cycles c and c-1. ``job.issue`` pulses in
cycle c+1 with every field valid in that cycle. A slot whose last input arrives in cycle a is ready in
cycle a+1 and is issued in cycle a+2 at the earliest. The scheduler is work-conserving: a ready slot is
picked in every cycle that meets these conditions, unless an apply is given instead (see Preparation,
banks and apply).

``pm.dp_request`` is high in the cycle in which the last input of a triggered slot arrives (not in a
cycle in which the slot is triggered or emptied), while a slot is ready, a preparation chunk is wanted
or an apply reservation is held, unless ``pm.park_stop`` is high, and in every cycle with
``job.issue``. The datapath clock therefore runs from the cycle in which a slot is first ready, so a
clock start never delays a pick, and it stays on until ``job.busy`` takes over. A slot that is
skipped at its check costs one enabled cycle.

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
   * - ``init``, ``restart``
     - see Integrator flags
   * - ``hold``
     - ``trip.override[n]`` in the pick cycle
   * - ``coef_bank``
     - the active bank of the axis, ``cfg.coef_active[n]`` in the pick cycle
   * - ``chunk``, ``prep_active``
     - 0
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
* Late. The time counter reaches the deadline of a triggered slot, or of an issued control job whose
  write point has not come in an earlier cycle. This is counted once per job. A late slot is still
  issued when it is ready, and an issued job always completes.

When both happen to one axis in one cycle, one pulse is given and both counters advance.

The write point of a job is where its result reaches the modulator, and the next load point can take
it only if it comes before the deadline:

.. list-table::
   :header-rows: 1

   * - job
     - write point
   * - ``law`` ``LAW_PI`` or ``LAW_DEADBEAT``
     - ``events.compares_ready[n]``, the compare write into the modulator's shadow
   * - ``law`` ``LAW_HYST_VAR`` or ``LAW_HYST_LIM``
     - ``vref.valid[n]``, the write of the switching references
   * - ``hold`` set (no reference is written)
     - ``job.done`` of the job

A job of axis n is followed from its pick cycle. Writes of an axis are matched to its jobs in issue
order, each to the oldest job still followed, and a write that finds no job is ignored. Up to two jobs
per axis are followed, because a job can issue in the second cycle after the previous job's ``done``,
before that job's compares are written. A third job ends the following of the oldest, which has already been
counted if it was late. Following ends for every job of the axis while it is disabled and while
``pm.parked`` is high.

Missed deadlines
----------------

Every check skip and every refilled event of an axis adds one to its run of events without an issued
job, and the issue of a control job of the axis clears the run. A gate skip neither adds to nor clears
the run, so an axis waiting for its angle raises no missed cause. When the run reaches ``SCHED_CTRL.MISSED_LIMIT``,
``fault.missed[n]`` pulses once, one cycle after the check skip or refill that brings the run to the
limit. A limit of 0 disables the cause. The run is cleared while the axis is
disabled or the block is parked.

Preparation, banks and apply
----------------------------

Every axis has two banks of derived coefficients in the datapath and one active-bank bit in the
scheduler, ``cfg.coef_active[n]``. Control jobs read the active bank and preparation jobs write the
other one, so a set is prepared while the axis keeps running on the old one. The bit is 0 after reset.

While ``cfg.commit_pending[n]`` is high the axis has a parameter set to prepare: the scheduler issues
PREP_CHUNKS jobs of kind ``JOB_PREPARE`` for the axis (the constant ``PREP_CHUNKS`` of the package),
one at a time, with ``job.chunk`` 0, 1, ..., PREP_CHUNKS - 1 in this order. A chunk is picked only in a
cycle with no ready slot and no apply reservation. The datapath keeps a chunk busy for at most 16
cycles, so preparation delays a job by at most the 16 cycles of the one chunk that is already running.
A sequence that has started runs to its end before another axis starts one. Otherwise
re-preparations (below) go first, and then the lowest axis number.

.. list-table::
   :header-rows: 1

   * - field
     - value at issue of a preparation job
   * - ``kind``
     - ``JOB_PREPARE``
   * - ``axis``
     - the axis being prepared
   * - ``chunk``
     - number of chunks already issued in the sequence
   * - ``coef_bank``
     - the inactive bank, the inverse of ``cfg.coef_active[n]`` in the pick cycle
   * - ``prep_active``
     - 1 in a re-preparation, 0 for a commit
   * - ``law``
     - ``PRM_MODE.law`` of the active set in the pick cycle
   * - ``init``, ``hold``, ``restart``
     - 0
   * - other fields
     - as for a control job of the axis, not used

Once the chunks have all been issued, the set is applied by a one-cycle pulse on ``cfg.apply[n]``, in
a cycle after one in which ``job.busy`` and ``job.issue`` were low, so no chunk or job of that axis is
running when its active set changes. ``events.apply_next[n]`` is high while a set is ready to be applied: its
commit is pending and not yet applied, every chunk has been issued and the coefficients of the axis
are valid. The modulator samples it before each carrier point and returns it with the job event as
``events.job_apply[n]`` (see Modulator, Events). A trigger with ``job_apply[n]`` high arms the axis,
and the arming ends with the apply, with a later trigger with ``job_apply[n]`` low, or when the set is
no longer ready (a host reset drops the commit). With the apply pulse in cycle t, the active-bank bit
takes its new value in cycle t+2 together with the host's copy of the shadow set, so law, gains and
derived coefficients change at the same clock edge:

* With a job. When slot n is picked, the axis is armed and none of the reasons below holds, the
  scheduler pulses apply in the cycle after the pick, in place of ``job.issue``. A slot of an axis that is not armed is issued with the
  active set. The host copies the shadow set in the following cycle, so the active set is new
  two cycles after the apply pulse. With apply in cycle t, no job is picked in cycles t and t+1, and in
  cycle t+2 only slot n may be picked, so the job of axis n is issued in cycle t+3 and is the first job
  computed with the new set, its ``law`` included. The reservation holds until that issue. If slot n is
  no longer ready in cycle t+2 (a refill), the reservation ends without a pick in that cycle, and the
  next job of axis n uses the new set.
* Without a job. When the axis is disabled, ``trip.tripped[n]`` is high or the block is parked, or
  when the axis is armed and the current run of events without an issued job is not zero, apply
  pulses in the cycle after the condition is seen. An armed slot that is skipped therefore gives the
  apply before the next job event, and one that is refilled gives it just after the refill, whose
  event is marked too. The law of a job thus changes after its carrier point only while the gates
  are off or held by protection. No slot is picked in the cycle of apply and the cycle after.

``cfg.commit_pending[n]`` is ignored in the cycle of apply and the cycle after, while the host clears it.
A commit that is dropped while it is prepared (a host reset) ends its sequence, and the next commit
starts again at chunk 0. No chunk is issued while ``pm.park_stop`` is high, so a commit made during
park is prepared and applied after the park has ended.

A core reset clears both banks in the datapath and the coefficients-valid bit of every axis
(``cfg.coef_valid[n]``, reset 0). From the first cycle after reset the scheduler prepares the active
set of every axis again on its own: a sequence of PREP_CHUNKS chunks with ``prep_active`` high, which
read the active set instead of the shadow set. In the first cycle after its last chunk in which
``job.busy`` and ``job.issue`` are low, the active-bank bit flips and ``cfg.coef_valid[n]`` rises, with
no apply pulse. The four axes take 4 x PREP_CHUNKS chunks in all, axis 0 first. While the
coefficients of an axis are not valid, every complete slot of the axis is skipped, so no job runs and
no compares load for it, and no commit of the axis is prepared or applied. A commit pending at that
time is prepared after the re-preparation of its axis.
Integrator flags
----------------

``job.hold`` is ``trip.override[n]``. ``job.init`` is set on a control job without hold when the axis
has an init request, or when the job's law is ``LAW_PI`` and the law of the active set in the previous
cycle was not (a law change to PI by apply). An init request is raised by ``trip.released[n]``, by a
rising ``cfg.axis_enable[n]``, by the fall of ``pm.parked``, in every cycle of ``trip.override[n]``,
and in the cycle in which the active law changes to ``LAW_PI``, so the first PI job after an apply
without a job carries init too. It is cleared by the issue of a control job of the axis without hold.
Jobs with hold therefore carry no init, and the first job after the override ends carries it.

``job.restart`` marks the first job after an outage, in which the gates were off: it is set on a job
with ``init`` when the axis has a restart request. A restart request is raised by the same causes as an
init request except the law change (release of a trip after re-arm, a rising enable, the end of park
and every cycle of override) and by a rising ``angle.valid[n]``, because the gates were held off while
the angle was not valid. It is 1 after reset and is cleared with the init request. A law change to
PI by apply therefore gives ``init`` alone, and a job after an outage gives both. An init or restart
request raised in the pick cycle of a job is carried by that job, because its issue clears the
request. A slot can be picked in the cycle in which ``angle.valid[n]`` rises, for example.

Latency measurement
-------------------

Each axis measures the cycles from ``sample.valid[n]`` to the next write point of the axis: a write
in cycle r after a valid in cycle v gives r - v. The write point is ``events.compares_ready[n]``, or
``vref.valid[n]`` when the last control job issued for the axis without hold had a hysteresis law. A
new valid before the write restarts the measurement, and a write without one is ignored. The last
and the largest values are kept, saturating at 0xFFFF. This is the figure compared with the block's
latency target, which is stated for synchronous sampling. In asynchronous mode a timer job uses the
latest vertex samples, so the figure also holds the wait from the vertex to the next timer tick.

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
     - reserved (the number of preparation chunks is fixed)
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
     - control jobs issued, counted from the issue cycle, wrapping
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
     - [6]
     - restart request
   * -
     -
     - [7]
     - active coefficient bank, as ``cfg.coef_active[n]``
   * -
     -
     - [12:8]
     - preparation chunks issued in the current sequence (commit or re-preparation)
   * -
     -
     - [13]
     - coefficients valid, as ``cfg.coef_valid[n]``
   * - 38
     - SCHED_GATE_SKIPS
     - [15:0]
     - gate skips, saturating, held at zero by STATS_CLEAR; [31:16] reads zero
   * - 39
     - \-
     - \-
     - reads zero

After a core reset every counter is 0, and SCHED_STATE has only the init and restart requests set.

Resets
------

``rst_ni`` empties every slot, ends the following of every issued job, clears the counters, the event
tags, the active-bank and coefficients-valid bits, the preparation counts and the fresh and lost
marks of the observer (see Sensorless observer, Scheduler), sets the init and
restart requests, and returns every output to its idle value (no issue, no apply, no pulse,
``dp_request`` low). The time counter restarts at 0. In the first cycle after reset the re-preparation
of the active sets begins (see Preparation, banks and apply), so ``dp_request`` rises in that cycle. A
core reset in the middle of a job leaves nothing to complete: the datapath is reset by the same
signal. The scheduler has no register in the host reset domain. A host reset alone clears the axis
enables and the pending commits at the host, so every slot is emptied and no apply is given, while
counters keep their values. Because the active sets return to their reset values with the host, the
coefficients-valid bit of every axis is cleared and the preparation counts are held at zero while
``cfg.host_reset`` is high, and no chunk is picked then. From the first cycle after the host reset
the active set of every axis is prepared again, as after a core reset. A chunk that is running when
the host reset begins completes into the inactive bank and is repeated.

Assertions
----------

The bound checker ``sid_sched_checker`` states these properties:

* ``job.issue`` follows a cycle with ``pm.en_dp`` high, ``job.busy`` low and ``pm.park_stop`` low, and
  never comes in two consecutive cycles.
* A slot that becomes ready follows a cycle with ``pm.dp_request`` high, unless ``pm.park_stop`` was
  high in that cycle.
* Every slot that becomes ready is issued exactly once, or counted as a refill overrun, or emptied by a
  disable or park, and a control job is issued only for a ready slot.
* A skipped slot is never issued, and no control job is issued while the coefficients of its axis are
  not valid.
* No control job is issued, and no slot is ready, while ``angle.valid`` of its axis is low.
* Of the ready slots, none with a smaller slack, or an equal slack and a lower axis number, is passed
  over outside an apply reservation. The slack is taken from the checker's own time counter and
  deadlines, for every pair of slots, as in the formal proof, and the slack of a triggered slot stays
  above -131069 cycles (the proof assumes it).
* A ready slot is picked in every cycle that allows a pick, and waits at most seven free cycles.
* A control job is issued only after both pairs with its event's tag have come, and its ``sin_park``,
  ``cos_park``, ``sin_out`` and ``cos_out`` are the values of those pairs.
* ``cfg.apply[n]`` is followed by no issue for two cycles.
* A control job with hold has init low, and one with restart has init high.
* Control jobs read the active bank and preparation chunks write the other. Chunks of an axis come in
  order from 0, with ``prep_active`` equal to the inverse of ``cfg.coef_valid[n]``, and an apply or a
  rise of ``cfg.coef_valid[n]`` follows a whole sequence of PREP_CHUNKS chunks.

Control datapath
================

The control datapath (``sid_dp``) runs the current-control arithmetic of all four axes, one job at a
time. A microcode sequencer steps the program selected by the job through a pipeline of two 18x18 signed
multipliers and a two-stage adder-limiter. Operands come from a scratch file that a job owns while it
runs, from the per-axis state file, from the job's inputs, from the active parameter set of the axis,
from the axis's derived coefficients and from a constant table. The programs are fixed in a ROM and
statically scheduled, so the datapath has no interlocks and every job of a program takes the same number
of cycles. The unit runs on the gated datapath clock and is reset by ``rst_ni``.

There are four programs: the PI law, the deadbeat law, the hysteresis reference and the preparation of
derived coefficients. A control job (``job.kind`` is ``JOB_CONTROL``) runs the program of ``job.law``:
``LAW_PI`` the PI program, ``LAW_DEADBEAT`` the deadbeat program, ``LAW_HYST_VAR`` and ``LAW_HYST_LIM``
the hysteresis-reference program. A preparation job (``JOB_PREPARE``) runs chunk ``job.chunk`` of the
preparation program.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - modport
     - use
   * - ``clk_i``
     - \-
     - gated datapath clock
   * - ``rst_ni``
     - \-
     - core reset, synchronous, active low
   * - ``cfg``
     - ``sid_cfg_if.dp``
     - active parameter sets ``prm`` (words 0 to 24), shadow sets ``prm_shadow`` (preparation),
       ``coef_active``, ``axis_enable``, CFG words 48 to 55; drives STATUS words 48 to 55 and
       ``dp_coef``
   * - ``pm``
     - ``sid_pm_if.dp``
     - operand isolation ``isolate_dp``; drives ``dp_busy``
   * - ``job``
     - ``sid_job_if.dp``
     - issued job; drives ``busy`` and ``done``
   * - ``vref``
     - ``sid_vref_if.dp``
     - voltage reference per axis: ``valid``, ``law``, ``v_alpha``, ``v_beta``, ``i_alpha_ref``,
       ``i_beta_ref``
   * - ``sw``
     - ``sid_switch_if.dp``
     - measured on-times ``ontime``, read by the hysteresis-reference program
   * - ``rec``
     - ``sid_record_if.dp``
     - one 128-bit record per control job
   * - ``obs``
     - ``sid_obs_if.dp``
     - one observer entry per observer job: ``valid``, ``axis``, ``e_alpha``, ``e_beta``, ``age``

Pipeline
--------

The sequencer fetches each ROM word into an instruction register one cycle ahead of its issue. An
instruction takes one cycle to issue and five more to produce its result:

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - operand
     - selects operands A (32 bits), B (an 18-bit mantissa with an exponent, or a 32-bit value to
       normalize), C and the limit D (32 bits each), counts the redundant sign bits of a value to
       normalize
   * - normalize
     - normalizes B, looks up Newton-Raphson seeds, forms the addend from C with its sign and the
       rounding constant
   * - multiply 1
     - partial products of A[31:14] x B and A[13:0] x B on the two multipliers, each in six 3-bit
       parts of B, and the addend less D for the comparison
   * - multiply 2
     - final product of each multiplier, the six parts reduced in carry-save form before one
       parallel-prefix add
   * - shift
     - shifts each product into the adder window by the instruction's shift plus the exponent of B,
       adds the lower 15 bits of the two products and the addend, and in parallel of the same terms
       less D
   * - limit
     - adds the upper bits of both sums, drops the guard bits (round half up), detects overflow of
       32 bits, and decides the minimum or maximum against D from the comparison made in parallel
       with the sum
   * - write
     - selects the sum, its saturated value or D, and writes the result into the scratch or state
       file

The wide adds (the upper sums, the addend less D and the final products, and the samples less their
offsets) are written as parallel-prefix adders, and the saturation and limit selection are made at the
write, so that every stage keeps its margin when synthesis trades speed for area.

The result of an instruction issued in cycle t is written at the end of cycle t+6, and an instruction
issued in cycle t+6 or later reads it, because an operand read in the cycle of a write takes the
value being written. One instruction issues per cycle. A dependent step therefore takes six cycles,
and the program fills the gaps with independent work.

Every product is a wide multiply: operand A is a full 32-bit value and B an 18-bit mantissa, so no
current, voltage or integrator is rounded to 18 bits inside a product. B is one of a PRM coefficient, a
derived coefficient word of the job's bank, a constant, a sine, a cosine or a 32-bit internal value
split into an upper 18-bit and a lower 14-bit part (two instructions together are exact), a
Newton-Raphson seed, or a 32-bit value normalized to an 18-bit mantissa with an exponent (relative error
at most 2^-17). Internal values are signed 32-bit with 26 fraction bits, so they lie in [-32, 32) per
unit with a resolution of 2^-26. Every result saturates to that range.

The preparation program also turns a 32-bit value into a coefficient word: the normalize stage
rounds it to an 18-bit mantissa with an exponent, and the word {exponent, mantissa} passes the adder
unchanged as the result.

While ``pm.isolate_dp`` is high, while no program runs and on a slot that issues no instruction, the
multiplier operands are zero. Isolation must therefore stay low while ``busy`` is high, because a job
run under isolation computes zero products.

Job timing
----------

The datapath latches every job field in the issue cycle. Counting the issue cycle as cycle 0:

.. list-table::
   :header-rows: 1

   * - event
     - PI program
     - deadbeat program
     - hysteresis reference
     - preparation chunk
   * - ``job.busy`` high
     - cycles 1 to 92
     - cycles 1 to 118
     - cycles 1 to 91
     - cycles 1 to 16
   * - first read of the parameter set
     - cycle 2
     - cycle 2
     - cycle 2
     - cycle 2
   * - ``vref.valid[axis]`` (not for a hold job or a job whose axis is disabled, see Outputs)
     - cycle 84
     - cycle 108
     - cycle 90
     - \-
   * - ``job.done``, ``rec.valid`` and STATUS update
     - cycle 92
     - cycle 118
     - cycle 91
     - cycle 16 (no record, no STATUS update)
   * - ``job.busy`` high, observer job
     - cycles 1 to 120, with a re-seed 1 to 129
     - cycles 1 to 153, with a re-seed 1 to 162
     - cycles 1 to 120, with a re-seed 1 to 131
     - \-
   * - ``job.done``, ``rec.valid`` and STATUS update, observer job
     - cycle 120, with a re-seed 129
     - cycle 153, with a re-seed 162
     - cycle 120, with a re-seed 131
     - \-
   * - ``obs.valid``, observer job
     - cycle 126, with a re-seed 135
     - cycle 159, with a re-seed 168
     - cycle 126, with a re-seed 137
     - \-

An observer job has ``job.observe`` set, and a re-seed job also ``job.reseed`` without
``job.restart``. A restart job takes the length without a re-seed. ``vref.valid`` comes in the same
cycle with or without the observer. ``done`` pulses in the last cycle in which ``busy`` is high. The
scheduler picks only while ``busy`` is low, so the next job issues in the second cycle after ``done`` at
the earliest. An issue while ``busy`` is high is ignored. ``pm.dp_busy`` is high while ``job.busy`` is high and, after ``done`` of an observer job, up to and
including the cycle of ``obs.valid``, so that the datapath clock runs until the entry has left. The
parameter set is read only from cycle 2 on, so a set applied together with the job is the one used.
The integrator and last-voltage state of the axis and the words of a coefficient bank are written at
the latest at the end of the ``done`` cycle, before the next job can read them. A preparation job
with ``job.chunk`` of PREP_CHUNKS or more writes nothing and completes like a chunk.

Job flags
---------

The state of an axis consists of the integrators I_d, I_q, the last applied voltage U_d, U_q and the
voltage applied before it, P_d, P_q, all in per unit. Reset sets every state of every axis to zero.
``job.restart``, ``job.init`` and ``job.hold`` of a control job act on it as follows.

* ``restart``: I, U and P of the axis are set to zero before the program reads them, in every law. The job
  is then computed as a job from rest. A restart job of the PI law is not a preload job, even with
  ``init`` set, so its output is the proportional and feedforward part with zero integrators.
* ``init`` without ``restart``: under the PI law the job is a preload job (PI step 8). The deadbeat and
  hysteresis-reference programs ignore it, because they use U as it is.
* ``hold``: under the PI law the job is a preload job that leaves the integrators at the preload. In
  every law a hold job leaves U and P unchanged and gives no ``vref.valid``, while its record and
  STATUS update are made.

A law change therefore needs no work in the datapath beyond the flags. The PI and deadbeat programs
write the U they read to P and the limited voltage to U. The hysteresis-reference program writes the
measured voltage to P and its hold voltage to U (see Hysteresis reference), which the modulator
applies in the changeover to a compare law. A change to PI
(with ``init``) therefore starts from the voltage that is applied when its first output loads, and a
change to deadbeat predicts with it.

Number formats and parameters
-----------------------------

A coefficient word (``sid_coef_t``) has the value mant x 2^(exp-17), with mant the signed 18-bit field
[17:0] and exp the signed 6-bit field [29:24]. A Q1.15 field has the value of its signed 16 bits divided
by 2^15.

.. list-table:: PRM words of the datapath
   :header-rows: 1

   * - word
     - name
     - field
     - meaning
   * - 0
     - ``PRM_MODE``
     - [1:0], [3:2], [7]
     - law, sample mode (preparation), ``ff_enable`` (PI)
   * - 1
     - ``PRM_PERIOD``
     - [15:0] unsigned
     - carrier period P in cycles (preparation)
   * - 3
     - ``PRM_VLIMIT``
     - [15:0] Q1.15, [31:16] unsigned
     - [15:0] radius L of the voltage circle, fraction of the DC-link voltage, 0 < L < 1; [31:16]
       filter share s of the deadbeat law, s = field / 65536
   * - 4 to 7
     - ``PRM_GAIN0`` + c
     - coefficient
     - gain g_c of channel c, per unit per raw count
   * - 8 to 11
     - ``PRM_OFFSET0`` + c
     - [24:0] signed integer
     - offset o_c of channel c, raw counts
   * - 12
     - ``PRM_KP_D``
     - coefficient
     - proportional gain Kp_d, per unit voltage per per-unit current
   * - 13
     - ``PRM_KI_D``
     - coefficient
     - integral gain Ki_d per sample
   * - 14
     - ``PRM_KP_Q``
     - coefficient
     - Kp_q
   * - 15
     - ``PRM_KI_Q``
     - coefficient
     - Ki_q per sample
   * - 16
     - ``PRM_KB``
     - coefficient
     - back-calculation gain Kb per sample, both axes
   * - 17
     - ``PRM_R``
     - coefficient
     - stator resistance R, per unit
   * - 18
     - ``PRM_LD``
     - coefficient
     - d inductance Ld, per unit
   * - 19
     - ``PRM_LQ``
     - coefficient
     - q inductance Lq, per unit
   * - 20
     - ``PRM_PSI``
     - coefficient
     - flux linkage psi, per unit
   * - 21
     - ``PRM_TS``
     - coefficient
     - sample interval Ts, per unit
   * - 22
     - ``PRM_WSCALE``
     - coefficient
     - W, per-unit electrical speed per turn per cycle
   * - 23
     - ``PRM_VDC_MIN``
     - [15:0] Q1.15
     - lower guard Vmin of the DC-link voltage, per unit, 1/8 <= Vmin < 1
   * - 24
     - ``PRM_HYST_SCALE``
     - coefficient
     - K_h, comparator counts per per-unit current (hysteresis reference)
   * - 28
     - ``PRM_OBS_G1``
     - coefficient
     - observer current gain G1
   * - 29
     - ``PRM_OBS_G2``
     - coefficient
     - observer EMF gain G2, per-unit voltage per per-unit current

Bits outside the listed fields are ignored. The control programs read the active set ``cfg.prm`` of
the job's axis. ``PRM_MODE.ff_enable`` switches the cross-coupling feedforward of the PI law on. The
gains must make the DC-link reading (channel 3) positive in normal operation.

CFG words 48 to 55 have no fields and no effect.

Coefficient banks
-----------------

Each axis has two banks of COEF_WORDS = 18 derived coefficient words, in coefficient format. A control
job reads bank ``job.coef_bank`` of its axis, and a preparation chunk writes bank ``job.coef_bank`` of
its axis, so the scheduler prepares a new set into the bank that the control jobs do not use.
``cfg.dp_coef[n][w]`` is word w of bank ``cfg.coef_active[n]`` of axis n, and the host reads it as
COEF0 to COEF17. A core reset clears both banks of every axis, so every word reads zero.

An instruction that takes its coefficient operand from the bank names the word by the low five bits
of its operand index. A word number of 18 or more reads as zero (mantissa and exponent 0). The
programs name words 0 to 17 only, and the bound checker ``sid_dp_checker`` states that every issued
instruction with a bank operand has an index below COEF_WORDS.

Preparation program
-------------------

The preparation program derives the coefficients that need a division from one parameter set, by
Newton-Raphson iterations on the multipliers from the seed tables, in PREP_CHUNKS = 8 chunks of 16 busy
cycles. Chunk c of axis n reads ``cfg.prm_shadow[n]``, or ``cfg.prm[n]`` when ``job.prep_active`` is
set, and writes bank ``job.coef_bank`` of axis n. The chunks of one preparation must run in the order 0
to PREP_CHUNKS - 1 with the same bank and an unchanged parameter set. Control jobs and chunks of other
axes may run between them, because the intermediate values are kept in the bank being prepared. Its
words therefore hold intermediate values until the last chunk has completed, and then the values of
the table below. Each bank's words are prepared for every committed set, whatever its law.

Each reciprocal 1/x is formed from the seed y0 of x by y1 = y0 (2 - x y0) and y = y1' (2 - x y1'),
where y1' is y1 rounded to an 18-bit mantissa. The program uses the internal values x_T = 16 Ts,
x_d = Ld / (16 Ts), x_q = Lq / (16 Ts) and x_P = P / 2048, and forms 1/x_T, 1/x_d, 1/x_q and 1/x_P.

.. list-table:: Derived coefficient words of a bank
   :header-rows: 1

   * - word
     - name
     - value
   * - 0
     - ``COEF_TS_LD``
     - Ts / Ld
   * - 1
     - ``COEF_TS_LQ``
     - Ts / Lq
   * - 2
     - ``COEF_GD_HI``
     - G_d = Ld / Ts rounded to a coefficient word
   * - 3
     - ``COEF_GQ_HI``
     - G_q = Lq / Ts rounded to a coefficient word
   * - 4
     - ``COEF_GD_LO``
     - Ld / Ts - G_d, with G_d the value of word 2
   * - 5
     - ``COEF_GQ_LO``
     - Lq / Ts - G_q, with G_q the value of word 3
   * - 6
     - ``COEF_RTS_LD``
     - R Ts / Ld
   * - 7
     - ``COEF_RTS_LQ``
     - R Ts / Lq
   * - 8
     - ``COEF_KA_D``
     - R (2 - R Ts / Ld) - (Ld / Ts - G_d)
   * - 9
     - ``COEF_KA_Q``
     - R (2 - R Ts / Lq) - (Lq / Ts - G_q)
   * - 10
     - ``COEF_KB_D``
     - -Lq (2 - R Ts / Ld - R Ts / Lq)
   * - 11
     - ``COEF_KB_Q``
     - Ld (2 - R Ts / Ld - R Ts / Lq)
   * - 12
     - ``COEF_KPSI``
     - psi (2 - R Ts / Lq)
   * - 13
     - ``COEF_INV_INTERVAL``
     - 1 / N, N the sample interval in cycles: 2P for sample modes SMP_ZERO and SMP_PERIOD, P for
       SMP_BOTH, P / 2 for SMP_QUAD
   * - 14
     - ``COEF_INV_TS``
     - 1 / Ts
   * - 15
     - ``COEF_PSI_RTS_LQ``
     - psi R Ts / Lq
   * - 16
     - ``COEF_OBS_SALIENCY``
     - c = (Ld - Lq) Ts / Ld
   * - 17
     - ``COEF_OBS_WTS``
     - W Ts

The values are those of the parameter words (R, Ld, Lq, psi, Ts as coefficients, P and the sample mode
of ``PRM_MODE``) in exact arithmetic. Words 2 and 3 are the gains rounded to 18-bit mantissas, and
words 4 and 5 carry the remainder, so that G_d + word 4 equals Ld / Ts, and G_q + word 5 equals
Lq / Ts, within 2^-20 relative. Words 2 and 3 are within 2^-16 of their values, relative. Words 8 to
12 are within the largest of 2^-16 relative, 2^-20 absolute and 2^-20 times the term whose difference
they scale (R for words 8 and 9, Lq for word 10, Ld for word 11 and psi for word 12), which governs near
cancellation. Words 8 and 9 carry in addition
the error of words 4 and 5, up to 2^-20 Ld / Ts and 2^-20 Lq / Ts. Every other word is within 2^-16
relative or 2^-24 absolute, whichever is larger, except word 15, which is formed as 2 psi less the
unrounded word 12 and is within 2^-16 relative or 2^-22 absolute. Words 2 to 5, 8 and 9 are checked with the G_d and G_q read from words 2 and 3. A word of value
zero reads 0x00000000, and the reserved bits of every word are zero.

These bounds hold inside these ranges: 2^-9 <= Ts < 2, 1/2 <= Ld / Ts < 512, 1/2 <= Lq / Ts < 512,
Ld < 16, Lq < 16, 0 <= R < 8, R Ts / Ld < 8, R Ts / Lq < 8, 0 <= psi < 8, and 64 <= P. Outside them the words saturate or lose precision, and the
program still completes with well-formed words. A set made for the PI law alone, with R, Ld, Lq, psi or
Ts left zero, therefore gives words that only the deadbeat program would use.

Word 16 is within the largest of 2^-16 relative, 2^-24 absolute and 2^-20 Ts while \|c\| < 32. Word 17 is
within 2^-16 relative while 2^7 <= W Ts < 2^22. Outside these ranges the words saturate or lose
precision and stay well formed. Word 17 holds W Ts for the host and is not read by the programs.

PI law
------

The PI program computes the following values of axis n, in this order, from the job's samples s_c
(``job.sample[c]``, integers), sines and cosines (``job.sin_park`` and the others divided by 2^30), speed
(``job.omega`` divided by 2^40, turns per cycle) and references (``job.id_ref``, ``job.iq_ref`` as
Q1.15). A job with ``job.hold`` set, or with ``job.init`` set and ``job.restart`` clear, is a preload
job. A job with ``job.restart`` set first clears I and U of the axis (see Job flags).

1. Channels: x_c = g_c (s_c - o_c) for c = 0 to 3. The phase currents are i_a = x_0, i_b = x_1,
   i_c = x_2, and the DC-link voltage is Vdc = x_3.
2. DC-link guard: V = max(Vdc, Vmin).
3. Clarke: i_alpha = c1 i_a - c2 (i_b + i_c), i_beta = c3 (i_b - i_c), with the ROM constants
   c1 = 87381 x 2^-17, c2 = 87381 x 2^-18 and c3 = 75675 x 2^-17 (2/3, 1/3 and 1/sqrt(3) to 17
   significant bits). A model uses these exact values.
4. Park with the ``PAIR_PARK`` pair: i_d = i_alpha cos_p + i_beta sin_p,
   i_q = i_beta cos_p - i_alpha sin_p.
5. Speed: w = W x omega when ``ff_enable`` is set, else w = 0.
6. Errors: e_d = id_ref - i_d, e_q = iq_ref - i_q.
7. Proportional and feedforward part: u_d = Kp_d e_d - w Lq i_q, u_q = Kp_q e_q + w (Ld i_d + psi).
8. Preload: in a preload job, I_d = U_d - u_d and I_q = U_q - u_q before the next step.
9. Unlimited voltage: v_d = u_d + I_d, v_q = u_q + I_q. In a preload job this is v_d = U_d, v_q = U_q.
10. Normalization: m_d = v_d / V, m_q = v_q / V.
11. Circular limit: k = min(1, L / sqrt(m_d^2 + m_q^2)), with k = 1 when m_d = m_q = 0. The limited
    values are m'_d = k m_d, m'_q = k m_q, v'_d = k v_d, v'_q = k v_q.
12. Inverse Park with the ``PAIR_OUT`` pair: v_alpha = m'_d cos_o - m'_q sin_o,
    v_beta = m'_d sin_o + m'_q cos_o.
13. Integrators, by back-calculation: I_d = I_d + Ki_d e_d + Kb (v'_d - v_d) and
    I_q = I_q + Ki_q e_q + Kb (v'_q - v_q). A hold job skips this step, so its integrators keep the
    preload of step 8.
14. Last voltage: P_d = U_d and P_q = U_q with the U read by the job, then U_d = v'_d, U_q = v'_q,
    except in a hold job, which leaves U and P unchanged.

The integrators and voltages are values in per unit; the limit and the outputs are fractions of the
DC-link voltage. The preload makes the first output of an init job equal the last applied voltage
(as limited by the circle at the present DC-link voltage), and a hold job reproduces the preload at
every sample without moving the integrators. Reset sets I and U of every axis to zero. The first job
after an outage (trip release, axis enable, park exit, re-arm) carries ``restart``, so it starts from
zero integrators and zero voltage, which is the voltage applied while the gates were off, and the loop
settles as after a step from rest.

Every value above is computed to within a few units of 2^-20 of the exact result, and a model
follows the steps in real arithmetic without rounding or saturation. Newton-Raphson iterations from
seed tables replace the divisions: one iteration of y(2 - V y) for 1/V and one of y(3/2 - s y^2 / 2)
for the inverse square root of s = (v_d^2 + v_q^2) / 16, each from a seed indexed by the 8 bits below
the leading one, which leaves a relative error below 5 x 10^-6. The program forms
k / V = min(1 / V, L / sqrt(v_d^2 + v_q^2)), with v_d^2 + v_q^2 floored at 2^-20, and applies it to
v_d, v_q and to their rotation v_d cos_o - v_q sin_o, v_d sin_o + v_q cos_o. This equals steps 10 to
12. For steps 13 and 14 it forms k = min(1, L V / sqrt(v_d^2 + v_q^2)) separately, so k is exactly 1
inside the circle, v' equals v there and back-calculation leaves the integrators alone. Because s is
held to 2^-26, the limit reaches full accuracy when L V >= 1/8.

The accuracy holds while every quantity and partial sum stays inside (-32, 32) per unit: the channel
values, I, u, v, Kp_d id_ref + I_d, Kp_q iq_ref + I_q + w psi, and v_d^2 + v_q^2 must stay below 512.
Beyond that range results saturate and no longer follow the model.

Deadbeat law
------------

The deadbeat program predicts the currents at the next sample from the voltage being applied during
the present interval and chooses the voltage that brings them to the references at the sample after
that (the predictive controller of the current-controllers review, recast for a permanent-magnet rotor
with one-step delay compensation). With the job's inputs and the state of the axis as in the PI law,
and R, Ld, Lq, psi, Ts and W from the active set, it computes:

1. Channels, DC-link guard, Clarke and Park: PI steps 1 to 4, giving V and the sampled currents
   i_sd and i_sq.
2. Speed: w = W x omega. ``ff_enable`` is ignored.
3. Sample correction, with U the last applied voltage of the axis, P the voltage applied before it
   (both zero after ``restart``) and s the filter share of ``PRM_VLIMIT``:

   i_d = i_sd - s (Ts / Ld) (U_d - P_d)

   i_q = i_sq - s (Ts / Lq) (U_q - P_q)

4. Prediction:

   i_d1 = i_d + (Ts / Ld) (U_d - R i_d + w Lq i_q)

   i_q1 = i_q + (Ts / Lq) (U_q - R i_q - w Ld i_d - w psi)

5. Voltage:

   v_d = R i_d1 - w Lq i_q1 + (Ld / Ts) (id_ref - i_d1)

   v_q = R i_q1 + w Ld i_d1 + w psi + (Lq / Ts) (iq_ref - i_q1)

6. Normalization, circular limit and inverse Park: PI steps 10 to 12, giving k, m'_d, m'_q, v_alpha and
   v_beta.
7. Last voltage: P_d = U_d and P_q = U_q with the U read by the job, then U_d = v'_d, U_q = v'_q,
   except in a hold job, which leaves U and P unchanged.

U is the limited voltage, so the prediction of the next job uses the voltage that is really applied
when the circle limits. After a hysteresis-reference job, U is its hold voltage and P the measured
voltage. Inside the circle, step 4 then gives i_d1 = i_d and i_q1 = i_q for the
currents of that job.

Step 3 removes the error that the sample filter makes when the voltage changes. With the event delay
E equal to the group delay of the filter, each sample is the filter's average over a window centred
on its carrier point, and the new compares load at that point. The slope of each current changes
there by (Ts / L) (U - P) per sample interval, because the resistive, cross-coupling and back-EMF
parts of the slope are continuous. A slope change at the centre of the window moves the sample by the
change times M, the half first moment of the filter's impulse response (the sum of h(t) |t| over the
window, divided by two, with h normalized to a sum of one). The share is s = M / N, N the sample
interval in cycles. For a sinc3 filter with oversampling ratio OSR and bit clock divider D, M is
13 OSR D / 64 cycles, within 1/OSR^2 relative, so

   s = 13 OSR D / (64 N)

For the setup of the top-level testbench (OSR 50, divider 20, N = 2000), s is 0.1015625, field 6656. A field of 0
turns the correction off. Another filter or event delay needs its own s, and a window that is not
centred on the carrier point leaves an error that step 3 does not model. Step 3 models the mean
slope only. The switching ripple of the phase currents is averaged out only by a window of whole
carrier periods, and the top-level setup's window of 1.5 periods passes a part of it that changes
with the duties, so a step can still be off by a few percent of its size after the second sample. U and P are in the dq frames
of their own jobs, and the rotation between those frames over one interval is neglected, so the
correction is off by about s (Ts / L) w Ts |P| at speed, w Ts being the electrical angle of one
interval.

A model follows the steps in double precision with the parameter words' exact values. The program
forms s Ts / Ld and s Ts / Lq from s and words 0 and 1 of the job's bank, rounds each to an 18-bit
mantissa, multiplies it by U - P formed at 32 bits, and adds the product to id_ref or iq_ref before
the Park sums, so that id_ref - i_d and iq_ref - i_q stay exact at 32 bits. The program evaluates the same law in an equal form that uses the derived coefficients of the
job's bank: the gains Ld / Ts and Lq / Ts multiply only id_ref - i_d and iq_ref - i_q, formed at 32 bits,
and each gain is applied as the rounded word plus its remainder (words 2 to 5), so the prediction's
rounding is not amplified by the gains. The cross-coupling is computed exactly. The program forms
w K, with K = 2 - R Ts / Ld - R Ts / Lq from words 6 and 7, at 32 bits, multiplies it by the parameter
words Lq and Ld into the cross-coupling gains -w Lq K and w Ld K, and applies each gain to i_q or i_d
in its upper and lower parts, as it does a sine. The speed term w^2 Ts of the resistive gains is
formed in the same way, and the back-EMF term w psi (2 - R Ts / Lq) is psi, the parameter word, times
w (2 - R Ts / Lq) formed at 32 bits. No cross-coupling or back-EMF term is therefore rounded to a
mantissa. Words 10 to 12 and 15 hold the rounded factors for the host and are not read by the
program. The voltage is summed at 1/8 of its value, so that a large step, whose voltage lies far
outside the circle, is limited in its own direction. The normalization,
limit and inverse Park are those of the PI program, with the same seeds, a second iteration for 1/V
and the rotation by the full 32-bit sine and cosine, applied to two forms of the squared magnitude, one
for a small voltage and one for a voltage above about 5 per unit. The limit flag is set when k < 1.
The reported voltages and the last voltage U are formed from v with k / V and k unrounded, because
every error in U returns in the next job's voltage with a gain close to one.

i_d, i_q, vd and vq (m'_d and m'_q) and v_alpha and v_beta are within 2 LSB of Q1.15 of the model when
the bank holds the prepared words of the active set, the parameters lie in the ranges of the
preparation program, L V >= 1/8, the channel values, U, P, U - P, w and the products of steps 3 and 4
stay inside (-32, 32) per unit, and v_d, v_q, every partial sum of step 5, the terms 2 w Ld i_d and 2 w Lq i_q and
the cross-coupling gains w Ld K and w Lq K stay inside (-256, 256). It holds over the whole speed
range, field weakening at a low DC link included, whatever the cross-coupling voltages are against V.
Outside these conditions results saturate or lose accuracy and are not held to the model. The bound
is for one job from the same U and P. A model that keeps its own U and P over a run of jobs inside the circle adds the design's rounding of each job to the next, with a gain close to one, while a job on
the circle scales the difference by k and a restart clears it.

Hysteresis reference
--------------------

Under the hysteresis laws the current loop is closed by the hysteresis path of the axis. The datapath
supplies its references, reports the voltage measured over the last sample interval, and keeps the
hold voltage that a change to PI or deadbeat starts from. With the job's inputs as in the PI law, the
on-time counts t_k = ``sw.ontime[axis][k]`` of phases k = 0 to 2 taken in the issue cycle, K_h from
``PRM_HYST_SCALE``, 1/N from word 13 of the job's bank, and R, Ld, Lq, psi and W from the active set,
the program computes:

1. Channels, DC-link guard, Clarke and Park: PI steps 1 to 4, giving V, i_d and i_q.
2. References in alpha and beta with the ``PAIR_OUT`` pair: r_alpha = id_ref cos_o - iq_ref sin_o,
   r_beta = id_ref sin_o + iq_ref cos_o.
3. Comparator counts: i_alpha_ref = floor(K_h r_alpha + 1/2) and i_beta_ref = floor(K_h r_beta + 1/2),
   saturated to the signed 18-bit range [-131072, 131071].
4. Duties of the last sample interval: d_k = t_k / N.
5. Measured voltage as a fraction of V, by the Clarke constants of PI step 3: m_alpha = c1 d_0 - c2
   (d_1 + d_2), m_beta = c3 (d_1 - d_2). The common part of the three duties drops out, as it does at
   the motor.
6. Park with the ``PAIR_PARK`` pair: m_d = m_alpha cos_p + m_beta sin_p, m_q = m_beta cos_p - m_alpha
   sin_p.
7. Speed: w = W x omega. ``ff_enable`` is ignored.
8. Hold voltage, the steady voltage of the machine at the present currents:

   u_d = R i_d - w Lq i_q

   u_q = R i_q + w Ld i_d + w psi

9. Normalization, circular limit and inverse Park: PI steps 10 to 12 applied to v_d = u_d and
   v_q = u_q, giving k, the limited hold voltage u'_d = k u_d, u'_q = k u_q, and h_alpha and h_beta,
   its inverse Park with the ``PAIR_OUT`` pair as a fraction of V.
10. Last voltage: P_d = V m_d and P_q = V m_q, the measured voltage in per unit, and U_d = u'_d,
    U_q = u'_q, except in a hold job, which leaves U and P unchanged.

``vref.valid[n]`` carries i_alpha_ref and i_beta_ref with ``vref.law[n]`` = ``job.law``, and
``vref.v_alpha[n]`` and ``vref.v_beta[n]`` carry h_alpha and h_beta. The modulator turns them into
compares like any voltage reference but does not apply them while the hysteresis path drives the
switching states. It applies them in the changeover to a compare law (see Changeover from hysteresis
in the Modulator section), so the first job of the new law starts from the voltage that is applied.
The reported voltages vd and vq are m_d and m_q, the voltage measured under hysteresis. The limit flag
is set when k < 1.

Inside the circle, the hold voltage is the one under which the deadbeat prediction (Deadbeat law,
step 4) keeps the currents at the i_d and i_q of the job. The first deadbeat job corrects its sample
(Deadbeat law, step 3) by the change from the measured voltage, the slope before the changeover, to
the hold. Over the changeover the currents move only
as far as their change since the job alters the steady voltage, for example by (Ts / Ld) w Lq di_q in
d at speed, di_q being the change of i_q since the job. The first deadbeat job predicts that movement
with the same U. The measured voltage is not used for U, because during a current step it is
the step's voltage, which would move the currents on over the changeover interval. A bumpless change
therefore needs R, Ld, Lq, psi and W of the machine in the set that is active under hysteresis, as the
deadbeat law does. The hold is limited like a PI or deadbeat voltage, so U, the compares and the first
output of a PI init job agree on the circle too. With a circle radius L above 1/sqrt(3) the circle
leaves the hexagon, and a hold outside the hexagon is saturated by the modulator, as any other voltage
there.

A model follows the steps in double precision with the parameter words' exact values. The program
forms w Ld and w Lq at 32 bits and applies them to i_d and i_q in upper and lower parts, as it does a
sine, so no cross-coupling term is rounded to a mantissa. It normalizes, limits and turns the hold
voltage as the PI program does its voltage (PI law, the paragraph after step 14). i_alpha_ref and
i_beta_ref are within 1 count of the model while K_h r_alpha and K_h r_beta stay inside the 18-bit
range. i_d, i_q, vd, vq, v_alpha and v_beta are within 2 LSB of Q1.15 of the model for
64 <= P and t_k <= N and L V >= 1/8, while w, w Ld, w Lq, w psi, each product of step 8 and the partial
sums of u_d and u_q stay inside (-32, 32) per unit, and u_d^2 + u_q^2 below 512. P is V m_d and V m_q
from the unrounded m_d and m_q, within 2^-16 relative or 2^-24 absolute, whichever is larger.

Observer segment
----------------

A control job with ``job.observe`` set runs the observer of its axis (see Sensorless observer) beside
its program. The observer words take the issue slots that the program leaves empty, and the words
that do not fit follow the program's last word. The program's results, ``vref`` and their cycles are
those of the same job without the observer, and the record and STATUS update come with the longer
job's ``done``. A job without ``job.observe`` runs as before and neither reads nor writes the observer
states. The observer fields of the job are latched in the issue cycle.

Each axis holds i_hat, e_hat and i_prev (alpha, beta), signed 32 bits with 26 fraction bits, reset to
zero by a core reset. ``job.restart`` in an observer job clears them before they are read. The segment
forms the steps of the Sensorless observer section in this equal form, with a = Ts / Ld (word 0),
c (word 16), 1/N (word 13) and V the guarded DC link:

* i[k]: under PI, the Clarke currents less the correction formed from U, P, words 0 and 1 and s,
  turned by the Park pair. Under deadbeat, the program's corrected i_d and i_q turned back by the Park
  pair in exact parts. Under the hysteresis reference, the Clarke currents.
* v = V (c2 T_alpha, c3 T_beta) / N, with T_alpha = 2 t_0 - t_1 - t_2 and T_beta = t_1 - t_2 formed
  exactly at issue.
* w_obs = W omega_obs and phi = w_obs Ts at 32 bits, from the parameter words.
* i_pred = i_hat + a (v - e_hat - R i_hat) + w_obs c J i_prev.
* Rot(phi) e = e + (C - 1) e + S J e, with the series in Horner form.
* A re-seed takes \|e_hat\| from one Newton-Raphson step of the inverse square root.

The entry's EMF e_out = e_hat - (phi / 2) J e_hat, that is (e_hat_alpha + (phi / 2) e_hat_beta,
e_hat_beta - (phi / 2) e_hat_alpha), is formed from the new e_hat by two instructions with phi
rounded to an 18-bit mantissa, and e_hat keeps the unturned value. These instructions can issue up
to the cycle before ``done`` and write ``obs.e_alpha`` and ``obs.e_beta`` directly, so both can change
in the cycles before ``obs.valid`` and are valid only with it. ``obs.valid`` pulses
OBS_ENTRY_DELAY = 6 cycles after ``done``, with ``obs.axis`` of the job and ``obs.age`` equal to
``job.age`` plus the cycles from the issue to ``obs.valid``, saturated at 65535. The entry is dropped
when the job's axis is disabled in any cycle from its issue to the cycle before ``obs.valid``.
The next job can
issue in the second cycle after ``done``, as after any job. A core reset between ``done`` and ``obs.valid`` drops the
entry.

i_hat, e_hat and i_prev after the job, and e_out against the model's e_hat turned back by phi / 2,
are within 2 LSB of Q1.15 of a double-precision model fed the same inputs,
the design's states, U and P, the parameter words' exact values and 1/N exact, when the bank holds the
prepared words of the active set inside the ranges of the preparation program and of words 16 and 17,
0 <= G1 <= 1 and G2 Ts / Ld <= 1/2, \|phi\| <= 0.7, \|w_obs\| <= 3 and \|w_obs (Ld - Lq)\| \|i_prev\| <= 2,
\|i_hat\| <= 2, \|i_prev\| and \|i[k]\| <= 1.4, \|e_hat\| <= 2.5, \|U - P\| <= 2.5, and the on-times
are at most N. G2 multiplies the error of the prediction, mostly the rounding of words 0, 13 and 16,
which is why G2 Ts / Ld is bounded.

The observer needs 38 to 46 instructions (47 to 55 with a re-seed), against 26, 16 and 19 idle issue
slots before the report of the PI, deadbeat and hysteresis-reference programs, so an observer job is
28 to 44 cycles longer than the same law's job with a sensor.

Outputs
-------

Outputs round to Q1.15 by round half up (floor(x 2^15 + 1/2)) and saturate to [-32768, 32767].
Under the PI and deadbeat laws ``vref.v_alpha[n]`` and ``vref.v_beta[n]`` carry v_alpha and v_beta, and
``vref.law[n]`` takes ``job.law`` with them. The hysteresis-reference program writes the values given
in its section. ``vref.valid[n]`` pulses once per control job, except a
hold job, which leaves all three unchanged. A job whose axis is disabled (``cfg.axis_enable[n]``
low) in any cycle from its issue to the cycle before its ``vref.valid`` also gives no ``vref.valid``
and leaves the references unchanged, so that no voltage computed before a disable reaches the
modulator after the axis is enabled again. Its state, STATUS words and record are written as usual.
The bound checker ``sid_dp_checker`` states that every ``vref.valid`` comes from a job whose axis
was enabled in every cycle from its issue to the cycle before. ``vref.i_alpha_ref[n]`` and
``vref.i_beta_ref[n]`` are written only by the hysteresis-reference program and keep their values
under the other laws.

The reported currents are i_d and i_q, under the deadbeat law the corrected currents of its step 3.
The reported voltages vd and vq are m'_d and m'_q, the limited
voltage as a fraction of the guarded DC-link voltage V (after normalization and after the limit), or
m_d and m_q under a hysteresis law. v_alpha and v_beta are the values sent on ``vref``.

.. list-table:: STATUS words of axis n, showing each control job's values from its ``done`` cycle
   :header-rows: 1

   * - word
     - content
   * - 48
     - i_d, Q1.15 sign-extended to 32 bits
   * - 49
     - i_q, Q1.15 sign-extended
   * - 50
     - vd, Q1.15 sign-extended
   * - 51
     - vq, Q1.15 sign-extended
   * - 52
     - [15:0] v_alpha, [31:16] v_beta, Q1.15
   * - 53
     - V, the guarded DC-link voltage, 32 bits with 26 fraction bits
   * - 54
     - flags: [0] limit active (k < 1), [1] DC-link guard active (Vdc < Vmin), [2] init, [3] hold,
       [5:4] law, [6] restart. Init, hold and restart are the job's bits under every law.
   * - 55
     - number of completed control jobs of the axis, every law and hold jobs included, wrapping at
       2^32

Record
------

``rec.valid`` pulses for one cycle with ``job.done`` of every control job, whatever the law and the
axis, hold jobs included. A preparation job gives no record. The datapath does not see the capture
selection of ``AX_CTRL``, so the capture buffer keeps the records of the selected axes and drops the
others. The job count of the record is the count of STATUS word 55 after the job, so the records of an
axis carry consecutive counts and a missing or repeated job shows as a gap or a repeat.

.. list-table:: Record fields
   :header-rows: 1

   * - bits
     - content
   * - [15:0]
     - i_d, Q1.15
   * - [31:16]
     - i_q, Q1.15
   * - [47:32]
     - vd, Q1.15
   * - [63:48]
     - vq, Q1.15
   * - [79:64]
     - sine of the Park angle, Q1.15 (``job.sin_park`` rounded, saturated)
   * - [95:80]
     - cosine of the Park angle, Q1.15
   * - [97:96]
     - axis
   * - [99:98]
     - law
   * - [103:100]
     - flags as STATUS word 54 bits [3:0]
   * - [104]
     - restart
   * - [111:105]
     - zero
   * - [127:112]
     - number of completed control jobs of the axis, low 16 bits, including this one

Reset
-----

A core reset stops a running program without ``done``, clears ``busy``, the scratch file, the state of
every axis (I, U and P), both coefficient banks of every axis, the STATUS words, the job counts, the record
and the voltage and current references. Because the scheduler is reset with the datapath, no job is lost
that was still expected to complete. The datapath accepts an issue in the first cycle after reset.

A host reset alone does not reach the datapath. A job that runs across it completes normally, with the
parameter words that it reads after the host has returned them to their reset values.

Hysteresis fast path
====================

Each axis has one hysteresis path (``sid_hyst``, parameter ``AXIS``) in its gated axis clock. It runs
the space-vector hysteresis controller of the current-controllers review, sections III.A and III.B, on
the axis's comparator-filter values without the datapath. It forms the alpha and beta current errors
against the latest references written by the datapath, passes them through three-level comparators,
picks a voltage vector from the switching table and hands the three switching states to the modulator,
which uses them in place of its compares while a hysteresis law is in use there. A minimum dwell time
and a switching-rate limit restrict every change of the switching state. The path never waits for the
datapath: it uses whatever reference is in its register, also while the datapath serves other axes.

PRM_MODE.law of the active set selects the form. LAW_HYST_VAR is the variable-frequency form, which may
change the switching state after every comparator-filter output. LAW_HYST_LIM is the limited-switching
form, which uses sign comparators (both bands taken as zero) and changes the switching state only at
the axis's sample events.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction or modport
     - use
   * - ``clk_i``
     - in
     - gated clock of the axis, ``clk_axis[AXIS]``
   * - ``rst_ni``
     - in
     - core reset, synchronous, active low
   * - ``cfg``
     - ``sid_cfg_if.hyst``
     - active set ``prm`` (PRM_MODE.law and words 25 to 27); drives STATUS words 56 to 63
   * - ``comp``
     - ``sid_comp_if.hyst``
     - ``valid``, ``value`` of the phase channels 0 to 2
   * - ``vref``
     - ``sid_vref_if.hyst``
     - ``valid``, ``law``, ``i_alpha_ref``, ``i_beta_ref`` from the datapath
   * - ``events``
     - ``sid_event_if.hyst``
     - ``sample_event``
   * - ``sw``
     - ``sid_switch_if.hyst``
     - ``hyst_active`` from the modulator; drives ``valid`` and ``state``
   * - ``trip``
     - ``sid_trip_if.unit``
     - ``override``

The module drives only index ``AXIS`` of each interface array. Cycles below are cycles of the axis
clock. The path sees no cycle while its clock is stopped, and every input it uses is quiet then.

Units and Clarke transformation
-------------------------------

The path computes in comparator counts, the unit of ``comp.value``, which is already taken relative to
the filter's mid-scale (the bank subtracts floor(Rc^N / 2)). The references are in the same counts: the
hysteresis-reference program of the datapath scales the per-unit alpha and beta references by
PRM_HYST_SCALE (word 24, comparator counts per per-unit current) and writes them as signed 18-bit
integers (``sid_hyst_ref_t``).

With va, vb and vc the values of channels 0, 1 and 2 of a comparator output, the Clarke transformation
on constants is, in integers (``>>>`` is an arithmetic shift, rounding towards minus infinity):

  s_alpha = 2 va - vb - vc,  i_alpha = (21845 s_alpha + 2^15) >>> 16

  s_beta = vb - vc,  i_beta = (37837 s_beta + 2^15) >>> 16

21845 / 2^16 stands for 1/3 and 37837 / 2^16 for 1/sqrt(3), so i_alpha and i_beta are the alpha and
beta currents with any common-mode part of the three channels removed. They span -21845 to 21845 and
-18919 to 18919. The errors are

  e_alpha = r_alpha - i_alpha,  e_beta = r_beta - i_beta

with r_alpha and r_beta the reference register, computed exactly (19 bits, no saturation).

Reference register
------------------

In every cycle in which ``vref.valid[AXIS]`` is high and ``vref.law[AXIS]`` is LAW_HYST_VAR or
LAW_HYST_LIM, the register takes ``vref.i_alpha_ref[AXIS]`` and ``vref.i_beta_ref[AXIS]``, which it
shows from the next cycle. A write under PI or deadbeat leaves it unchanged. A core reset clears it,
and nothing else does, so after a trip or a law change the path uses the old reference until the
datapath writes a new one.

Comparators, selection and switching table
------------------------------------------

Each error goes through a three-level comparator with the half-band h (BAND_ALPHA or BAND_BETA under
LAW_HYST_VAR, 0 under LAW_HYST_LIM). The comparator keeps its level L (-1, 0 or +1) from its previous
evaluation, and the new level is the first that applies:

.. list-table::
   :header-rows: 1

   * - condition
     - new level
   * - e > h
     - +1
   * - e < -h
     - -1
   * - previous level +1 and e > 0
     - +1
   * - previous level -1 and e < 0
     - -1
   * - otherwise
     - 0

A level therefore leaves 0 when the error leaves the band and returns to 0 when the error crosses
zero. With h = 0 it is the sign of the error, which is the sign comparator of section III.B.

The selection bit S is 1 when the phase-b error of the error vector (e_alpha, e_beta) is smaller in
magnitude than its phase-c error, the \|delta i_b\| < \|delta i_c\| test of section III.A. Since
delta i_b^2 - delta i_c^2 = -sqrt(3) e_alpha e_beta, S is computed exactly from the signs: S is 1 when
e_alpha and e_beta are both non-zero and of the same sign, and 0 otherwise (a tie gives 0).

The switching table gives the state (Sa, Sb, Sc) of phases a, b and c, 1 requesting the high side. It
picks the active vector that drives the current error towards zero: the alpha and beta components of
the vector have the signs of the levels, and where the beta level alone is set, S picks the vector
whose alpha component has the sign of e_alpha.

.. list-table::
   :header-rows: 1

   * - L_alpha
     - L_beta
     - S
     - state (Sa Sb Sc)
   * - +1
     - +1
     - any
     - 110
   * - +1
     - 0
     - any
     - 100
   * - +1
     - -1
     - any
     - 101
   * - 0
     - +1
     - 1
     - 110
   * - 0
     - +1
     - 0
     - 010
   * - 0
     - 0
     - any
     - zero vector
   * - 0
     - -1
     - 1
     - 001
   * - 0
     - -1
     - 0
     - 101
   * - -1
     - +1
     - any
     - 010
   * - -1
     - 0
     - any
     - 011
   * - -1
     - -1
     - any
     - 001

The zero vector is resolved against the present switching state Q when the change is decided: it is 111
when at least two phases of Q are high and 000 otherwise, so that at most one phase switches into it.
The table value with the zero vector resolved is the target T.

Evaluation pipeline
-------------------

An evaluation starts in every cycle t in which ``comp.valid[AXIS]`` is high.

.. list-table::
   :header-rows: 1

   * - cycle
     - step
   * - t
     - ``comp.value[AXIS][0..2]`` are read
   * - t + 3
     - the errors use the reference register as it is in this cycle (written by a ``vref.valid`` in
       cycle t + 2 or earlier)
   * - end of t + 4
     - new levels and S are registered as the candidate, when the path is armed in cycles t + 3 and
       t + 4; otherwise the evaluation is dropped and the levels are not changed
   * - t + 5
     - the candidate is visible; under the variable form the state may change at the end of this cycle
   * - t + 6
     - earliest cycle with the new ``sw.state``

The candidate holds until the next evaluation. Comparator outputs of one axis are at least 8 x 16
cycles apart, so evaluations never overlap.

Switching state
---------------

The path drives ``sw.valid[AXIS]`` high in every cycle in which it is armed and ``sw.state[AXIS]`` with
the switching state Q, bit k for phase k. While it is not armed ``valid`` is low and Q is 000. Q changes
to T at the end of a cycle c (it shows T from cycle c + 1) when all of these hold in cycle c:

* the path is armed and not disarmed in this cycle, and a candidate exists since it was armed;
* T differs from Q;
* the form allows it: under the variable form in any cycle, under the limited form only when
  ``events.sample_event[AXIS]`` is high in cycle c;
* the dwell time has passed: c - c0 >= DWELL, c0 being the cycle of the previous change since the path
  was armed (no previous change passes);
* a token is available, or RATE_PERIOD is 0.

A candidate that cannot be applied stays pending. Under the variable form it is applied in the first
later cycle in which the conditions hold, unless a newer evaluation has replaced it. Under the limited
form it waits for a later sample event, and an event that finds the limits closed changes nothing.

Two changes of Q at the ends of cycles c1 < c2 therefore satisfy c2 - c1 >= DWELL, so each switching
state is shown for at least DWELL cycles (DWELL of 0 or 1 allows a change in every cycle).

Switching-rate limit
--------------------

The rate limit is a token bucket of capacity B = BURST (0 taken as 1). While the path is armed, a
refill counter K runs: in each cycle, when K >= RATE_PERIOD - 1 it returns to 0 and one token is added,
and otherwise it counts up. Each change of Q spends one token. In one cycle the bucket becomes
min(B, tokens - spent + added), and a change needs at least one token at the start of its cycle.
Tokens are never negative, so the number of changes of Q in any W consecutive cycles is at most
B + ceil(W / RATE_PERIOD). A RATE_PERIOD of 0 disables the limit: no token is needed or spent, the
bucket stays full and K stays 0. When the path is not armed, the bucket is full (B tokens) and K is 0.

Current error
-------------

The bands bound the comparator errors only up to the delay of the loop, so the current error at the
machine exceeds the half-band by the change of the current during that delay. From the last
modulator bit that moves a comparator output out of its band to the change at ``gate_o``, the delay is
at most D = Dc + Ic + 6 + Dg cycles. Dc is the group delay of the comparator filter (order x OSR / 2
modulator periods), Ic one comparator output interval (OSR modulator periods), 6 the path's pipeline
above, and Dg the delay from ``sw.state`` to ``gate_o`` through the modulator's dead-time stage and
the gate stage, the turn-on dead time included (see Modulator). Under the variable form, and while
neither the dwell nor the rate limit holds a change, each alpha and beta error therefore stays within
its half-band plus D times the largest slope of that current, which for the load is at most
(2/3 Vdc + E) / L in per unit, the largest inverter vector lined up with the back EMF of amplitude E
across the smaller inductance L. A change held by the dwell or the rate limit adds its wait to D, and
a moving reference adds its own change over D. Under the limited form the state changes only at
sample events, so the interval between two sample events is added to D. Overshoot beyond this bound
is a fault of the path.

Arming and inactive states
--------------------------

The path is armed from the cycle after a cycle w in which ``vref.valid[AXIS]`` is high with a
hysteresis law and the path is not disarmed. It stays armed until it is disarmed, at the end of any
cycle in which

* ``trip.override[AXIS]`` is high (the axis is tripped, disabled or the block is parked), or
* the active law is PI or deadbeat and ``sw.hyst_active[AXIS]`` is low (the modulator no longer uses
  hysteresis states).

Disarming wins over arming and over a change in the same cycle. At the end of the disarming cycle Q
becomes 000, both levels 0, the candidate is dropped, the dwell is satisfied and the bucket is full, so
the next arming starts as after reset. A path that is not armed evaluates nothing and leaves Q at 000.

After a change from a hysteresis law to PI or deadbeat, the path therefore keeps switching with its
last reference until the modulator takes the first compares of the new law, and stops in the cycle
after. The modulator does not use these states in its changeover before those compares (see Modulator,
Changeover from hysteresis). After a change to a hysteresis law it starts with the first reference of
the new law, and the modulator takes its states from the load point of that reference (see the
Modulator section).

The form in use is taken from the active law in every cycle in which it is LAW_HYST_VAR or
LAW_HYST_LIM, and held otherwise. It resets to the variable form. Because the active set changes only
at a loop boundary, so do the form, the bands, the dwell and the rate limit. A new BURST below the
tokens held cuts the bucket to B in the cycle it applies.

Parameter words
---------------

Words 25 to 27 of the parameter set are shadowed, committed and applied with the rest of the set.
Words 28 to 31 are reserved. PRM_HYST_SCALE (word 24) is used by the datapath.

.. list-table::
   :header-rows: 1

   * - word
     - name
     - bits
     - field
   * - 25
     - PRM_HYST_BAND
     - [15:0]
     - BAND_ALPHA, half-band h of the alpha comparator in counts, unsigned
   * -
     -
     - [31:16]
     - BAND_BETA, half-band h of the beta comparator in counts, unsigned
   * - 26
     - PRM_HYST_DWELL
     - [15:0]
     - DWELL, minimum cycles between two changes of the switching state
   * - 27
     - PRM_HYST_RATE
     - [15:0]
     - RATE_PERIOD, cycles per token; 0 disables the rate limit
   * -
     -
     - [23:16]
     - BURST, bucket capacity in changes; 0 is taken as 1

CFG words 56 to 63 of each axis are reserved for the hysteresis path and read zero.

Status
------

.. list-table::
   :header-rows: 1

   * - word
     - name
     - bits
     - field
   * - 56
     - HYST_STATE
     - [2:0]
     - Q, switching state of phases 0 to 2
   * -
     -
     - [3]
     - ARMED
   * -
     -
     - [4]
     - LIMITED, the form in use is LAW_HYST_LIM
   * -
     -
     - [5]
     - CANDIDATE, an evaluation since the path was armed
   * -
     -
     - [9:8], [11:10]
     - L_alpha, L_beta of the candidate, two's complement (01 is +1, 11 is -1)
   * -
     -
     - [12]
     - S of the candidate
   * -
     -
     - [23:16]
     - tokens in the bucket
   * - 57
     - HYST_CURRENT
     - [15:0], [31:16]
     - i_alpha, i_beta of the latest evaluation, signed counts
   * - 58
     - HYST_REF_ALPHA
     - [31:0]
     - r_alpha, sign-extended
   * - 59
     - HYST_REF_BETA
     - [31:0]
     - r_beta, sign-extended
   * - 60
     - HYST_ERROR
     - [15:0], [31:16]
     - e_alpha, e_beta of the latest evaluation, saturated to -32768..32767
   * - 61
     - HYST_COUNT
     - [15:0]
     - CHANGES, changes of Q (wraps)
   * -
     -
     - [31:16]
     - HELD, decision points at which T differed from Q and the dwell or the rate limit held the change
       back (wraps). A decision point is a sample event under the limited form, and the first cycle
       of each new candidate under the variable form.
   * - 62, 63
     - \-
     - \-
     - read 0

Words 57 and 60 take the values of every evaluation, armed or not. Every status field is reset to zero
by a core reset, except the tokens, which read the capacity B of the active set whenever the path is
not armed or RATE_PERIOD is 0.

Reset
-----

A core reset clears the reference register, the pipeline, the levels and the candidate, disarms the
path (``sw.valid`` low, Q = 000), fills the bucket, satisfies the dwell and clears the counters. The
power manager keeps the axis clock running during reset. A host reset alone returns the active set to
zero (law PI) and clears the axis enable, so the path disarms through ``trip.override`` and the law.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - reference write and an evaluation
     - the evaluation uses the register of its cycle t + 3; a write in cycle t + 2 or earlier counts
   * - arming and disarming in one cycle
     - the path stays disarmed
   * - a change and a disarm in one cycle
     - Q becomes 000 and the change is not counted
   * - a change and a token refill in one cycle
     - both count: the bucket becomes min(B, tokens - 1 + 1)
   * - sample event and a new candidate under the limited form
     - the event uses the candidate visible in its cycle; one written at the end of the event's cycle
       waits for the next event

Modulator
=========

Each axis has one modulator (``sid_pwm``, parameter ``AXIS``). It runs the axis's up-down carrier,
produces the sample events, job events, deadlines and load points of the axis, turns the datapath's
alpha and beta voltages into three compares, and delivers six gate requests after dead time to the gate
stage. The carrier, the events and the gate-enable state run on the ungated clock ``clk_i``, so the
carrier phase survives clock gating. The reference stage, the compares, the dead-time stage and the
on-time measurement run on the axis clock ``clk_axis_i``. Both parts are reset by ``rst_ni``.

The power manager stops the axis clock while the axis is disabled or parked, after one further edge
that ends the first cycle with ``cfg.axis_enable[AXIS]`` low or ``pm.parked`` high (see Power manager,
Domain enables). The modulator uses that edge to drop the results in the reference stage and the
on-time counts under way, as given in Reference stage and in Hysteresis law and on-time measurement,
so that none of them is released after the clock returns.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction or modport
     - use
   * - ``clk_i``
     - in
     - ungated clock: carrier, events, gate enable, carrier tests of the compares
   * - ``clk_axis_i``
     - in
     - gated clock of the axis: reference stage, compares, dead time, on-time measurement
   * - ``rst_ni``
     - in
     - core reset, synchronous, active low
   * - ``cfg``
     - ``sid_cfg_if.pwm``
     - ``restart``, ``axis_enable``, ``evt_lock_lost``, active set ``prm``, PRM_MODE of the shadow set
       ``prm_shadow``, ``apply``, CFG words 16 to 23; drives STATUS words 40 to 47
   * - ``events``
     - ``sid_event_if.pwm``
     - ``apply_next`` from the scheduler; drives ``sample_event``, ``job_event``, ``job_apply``,
       ``deadline`` and ``compares_ready``
   * - ``vref``
     - ``sid_vref_if.pwm``
     - ``valid``, ``law``, ``v_alpha``, ``v_beta`` from the datapath
   * - ``comp``
     - ``sid_comp_if.pwm``
     - ``current_pos``, ``current_neg`` per phase, for dead-time compensation
   * - ``sw``
     - ``sid_switch_if.pwm``
     - switching states of the hysteresis path; drives ``hyst_active`` and ``ontime``
   * - ``trip``
     - ``sid_trip_if.unit``
     - ``released``
   * - ``gate``
     - ``sid_gate_if.pwm``
     - drives ``request``, ``dead_high`` and ``dead_low``
   * - ``pm``
     - ``sid_pm_if.unit``
     - ``en_axis``, ``parked``

The module drives only index ``AXIS`` of each interface array.

The tests of the carrier against the compares are registered one cycle ahead on ``clk_i``: the vertex
tests, and for the compare in use and the target compare of each phase the switching test, the
equality with the carrier and the full test (compare >= P). Each test is taken from the carrier
value, direction and P of the next cycle and from the next value of its compare, and in reset from
the restart position and zero compares. While ``pm.en_axis`` is low the axis clock takes no edge, so
the tests keep the held compares and follow the carrier. Every registered test equals the test of
the present carrier in every cycle after reset, which the bound checker asserts.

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
   compares are transferred. Compares whose PERIOD differs from P are transferred only at a zero
   vertex (see Load points), so P changes only there while the gates run.
#. While the running flag (see Gate enable) is low, P takes the active PRM_PERIOD at every zero vertex.
#. Otherwise P holds.

After reset and on every ``cfg.restart`` pulse (the four modulators see the same pulse) the carrier
restarts at its programmed phase CFG_PWM_PHASE: the cycle after the reset ends, or after the cycle
with ``restart`` high, has x = PHASE. A PHASE of 2P or more restarts at x = 0. At reset P is the
active PRM_PERIOD, and at a restart P holds, also when the carrier restarts at a vertex. A PERIOD that
would have taken effect there waits for the next zero vertex, as does rule 2. A quarter-period stagger
of four axes with P = 1000 is PHASE = 0, 500, 1000 and 1500.

A restart moves the carrier of a running axis without cutting a pulse. Under a compare law every
started phase holds its switching state from the first cycle after the ``restart`` cycle until the
carrier reaches an edge into that state (x = c on the rising half for a low state, x = 2P - c on the
falling half for a high state, c being the compare in use), or at once when c is 0 or at least P and
the state matches it, and at the next vertex when c is 0 or at least P and the state differs. From there the phase follows the carrier again, so the held pulse lasts until a
whole pulse of the carrier has passed. A phase takes no new compare while it holds.

Compares and gate requests
--------------------------

Phase k (0 to 2, leg k) has a compare c in use. Its switching state in cycle x is high (high side
requested) when

  x < c  or  x >= 2P - c

so the high side is requested for 2c cycles per period, centred on the start of the zero vertex. c = 0
is 0% (never high) and any c >= P is 100% (always high). In hysteresis law (below) the switching
state is the latest ``sw.state[AXIS][k]`` instead.

The dead-time stage turns the switching state s into gate requests. Each phase has its own dead times
in use. When a phase takes a compare (see Load points), DT_HIGH and DT_LOW latched with it become the
phase's next dead times, and these come into use at the next edge of s, in the cycle of the edge. A new
CFG_PWM_DEAD therefore acts on a phase from the first edge after it took the first compares computed for
it, and a turn-on delay under way keeps the dead time it started with. In every cycle in which the phase
is not started (see Gate enable), the start cycle included, its next dead times (those taken in that
cycle included) come into use without an edge, so the first pulses after a start use the dead times of
the compares that started it. With D_H and D_L the dead times
in use in cycle t, ``gate.request[AXIS][2k]``
(high side) in cycle t+1 is high when s is high in cycle t and either it was high in cycle t or s was
high in every cycle from t - D_H to t. ``gate.request[AXIS][2k+1]`` (low side) follows the same rule
with s low and D_L. A request that is on therefore stays on while s holds, also when its dead time
grows. The off-to-on gap between the two requests of a leg is exactly D_H cycles before a high-side
turn-on and D_L cycles before a low-side turn-on, and a dead time of 0 switches both in the same
cycle. The gate stage adds one register, so ``gate_o`` in cycle
t+2 follows the carrier in cycle t. Both requests of a phase are low while the phase is not started (see
Gate enable).

For the gate stage's dead-time guard the modulator drives ``gate.dead_high[AXIS][k]`` and
``gate.dead_low[AXIS][k]``: D_H and D_L in use by phase k while the running flag is high and the phase is
started, and DT_HIGH and DT_LOW of CFG_PWM_DEAD otherwise. Both are registers of the axis clock or
configuration words, so they hold while the axis clock is stopped.

Reference stage
---------------

In the cycle v in which ``vref.valid[AXIS]`` is high the stage samples ``v_alpha``, ``v_beta``, ``law``,
the active PRM_PERIOD (clamped to 16 or more, written P' below), ``comp.current_pos`` and
``current_neg`` of the axis, and DT_HIGH, DT_LOW, MIN_PULSE and AMOUNT from the CFG words. It also
samples the loaded settings: DT_HIGH, DT_LOW and MIN_PULSE of the last transfer when the running flag is high
in cycle v, and the values just sampled from the CFG words otherwise (old values DT_HIGH0, DT_LOW0 and
MIN0 below). The compares are computed in integers with 17 fraction bits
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
     - if 0 < c and 2c < LH then c = 0; otherwise, if c < P' and 2 (P' - c) < LL then c = P', with
       LH = max(DT_HIGH + MIN_PULSE, DT_HIGH0 + 2 MIN_PULSE - MIN0) and
       LL = max(DT_LOW + MIN_PULSE, DT_LOW0 + 2 MIN_PULSE - MIN0)

The minimum-pulse test uses the widths the gates will show: a high-side pulse is 2c - DT_HIGH cycles
and a low-side pulse 2(P' - c) - DT_LOW cycles. When the settings change, a pulse in progress when a
phase takes the new compare is formed by the old turn-on (half at least (DT0 + MIN0) / 2, turned on
after DT0) and the new turn-off, and the second term of LH and LL sizes the new half so that such a pulse
is still MIN_PULSE wide. While the settings hold, both terms are equal. AMOUNT is in compare counts, one
count moving each edge by one cycle. The scaling uses one 16 x 18 multiplier for the three phases,
one product per cycle. The multiplier has two pipeline stages: the first forms the products with the low
and the high byte of P', the second adds them.

The three compares, P', the law, DT_HIGH, DT_LOW and MIN_PULSE are written into the shadow at the end
of cycle v+9, and
``event.compares_ready[AXIS]`` is high in cycle v+10. A new valid may come every three cycles. A second
result before the shadow is transferred replaces the first.

The stage counts these cycles on the axis clock. A result is dropped, with no write into the shadow
and no ``compares_ready``, when ``cfg.axis_enable[AXIS]`` is low or ``pm.parked`` is high in any of
its cycles v to v+9. A result is therefore never in flight while the axis clock is stopped, and a
``vref.valid`` that comes while it is stopped is not seen at all.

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

The shadow is transferred into a load-point cycle when, in the cycle before, it held compares that
had not been transferred (``compares_ready`` in that cycle counts) and the running flag was not being
cleared (see Gate enable). Compares ready in cycle r therefore load at a load point in cycle r+1 at the
earliest, and under immediate load in cycle r+1. PWM_COUNT [15:0] counts the transfers and shows each
new count from the cycle that the compares were transferred into.

Compares whose P' differs from the P in use are the exception: they are transferred only into a zero
vertex (not a restart cycle), whatever the load mode.
At a zero vertex the pulse that spans the change is a high pulse of c cycles on each side, which does not
depend on P, and the low pulse that follows lies wholly in the new period.

A transfer sets each phase's target. A phase takes its target as the compare in use in the first cycle,
from the transfer on, in which one of these holds:

* the switching state is the same under the compare in use and under the target;
* the cycle is a vertex, both compares are 0 or at least P, and the compare in use has been in use since
  the previous vertex;
* the phase is not started (see Gate enable).

A phase that took its target by the second rule takes no other target before the next vertex. In the
usual case (the new pulse overlaps the old one at the vertex) every phase takes its target at the
load point. A phase also takes the dead times of its target when it takes the target, for use from its next edge.
Under these rules
no phase makes more than one edge in a half period, and no gate pulse narrower than MIN_PULSE appears,
under every load mode and across a change of PERIOD, DT_HIGH, DT_LOW or MIN_PULSE or a restart, as long
as MIN_PULSE plus either dead time is at most P and the settings change at most once between two
transfers. A pulse that spans a change of MIN_PULSE is at least the smaller of the old and new value
wide. A target replaced by a newer transfer before it was taken is never used.

The law latched with the compares takes effect at the transfer: LAW_HYST_VAR and LAW_HYST_LIM select
the hysteresis switching states, LAW_PI and LAW_DEADBEAT the compares. A change from a compare law to
hysteresis therefore takes effect at the load point of the first reference written under the hysteresis
law (the datapath writes it with ``vref.valid``, and its compares are computed and transferred like any
other). While hysteresis is in use every target is taken at once. A change from hysteresis to a
compare law starts with a changeover at the carrier point of the first job of the new law, and the
first compares of the new law end it (see Changeover from hysteresis). A change between PI and
deadbeat needs no changeover, because the compares of the last job of the old law carry the voltage U
that the first job of the new law starts from.

At the transfer that starts hysteresis, a phase keeps its switching state until the gate request of
that state is off or has been on for MIN_PULSE cycles (the value latched with that transfer), and the
rule stays in force for the phase until it makes an edge that the rule did not delay, so the last
pulse of the compares is not cut by the switching states.

When hysteresis ends without a changeover (the cases are given in Changeover from hysteresis), every
phase takes its target at once at the transfer and holds its switching state as after a restart (see
Carrier), and a phase whose compare is 0 or at least P but whose state differs is released at the next
vertex.

Gate enable
-----------

The running flag of the axis (PWM_CARRIER bit 17) goes high at the first transfer of compares written
since it was last cleared, and is high in that load-point cycle. It is cleared, and the shadow emptied, in the cycle after any of:

* ``cfg.axis_enable[AXIS]`` low, ``pm.parked`` high or ``pm.en_axis[AXIS]`` low (held clear while any
  of them lasts);
* ``trip.released[AXIS]``;
* ``cfg.evt_lock_lost[AXIS]``, the pulse with which the sigma-delta bank reports that the axis has
  lost lock;
* ``angle.valid[AXIS]`` low (held clear while it lasts). Compares ready while the angle is not valid
  are dropped, so the gates come back only with compares whose ``compares_ready`` comes after the last
  cycle with the angle not valid.

Compares count as written when their ``compares_ready`` comes after the last cycle with a cause, even
if their ``vref.valid`` came before it, except that a disable or park drops the results in the
reference stage (see Reference stage). The compares that set the running flag again after a disable
or park therefore come from a ``vref.valid`` in a cycle after the last one with a cause. While the
running flag is low every request is low, and so is
every request in the cycle of ``trip.released[AXIS]``, so that no request of the compares from before
a trip reaches the gates when the override ends.

After a loss of lock the samples of the axis are unsettled for three decimations and no job is issued
for them, so the compares that set the running flag again come from the first job issued after the samples
have settled, or from a job that was already in the datapath at the pulse. A ``job_event`` that brings
no new compares (a job that was not issued or was late) does not clear the running flag. The compares in use
hold, and a run of sample events without an issued job is a trip cause of protection.

After the running flag rises each phase starts separately, so that its first pulse and gap are whole.
With c its compare in use, a phase starts in the first cycle with the running flag high that is the cycle
x = 2P - c for 0 < c < P, the zero vertex for c = 0, or the period vertex for c >= P, which is
where a high or low stretch of the carrier begins. Under a hysteresis law it starts at once. Its requests stay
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

``event.job_apply[AXIS]`` is valid in every ``job_event`` cycle. It is the value of
``event.apply_next[AXIS]`` (see Preparation, banks and apply) in the cycle before the carrier point of
the event, or in asynchronous mode in the cycle before the job event. The scheduler applies a committed
set with a job only for a job event with ``job_apply`` high, so the modulator knows at the carrier point
which job is the first of a new set.

Events run whether the axis is enabled or not.

Hysteresis law and on-time measurement
--------------------------------------

The modulator keeps the latest ``sw.state[AXIS]``, taken in each cycle with ``sw.valid[AXIS]`` high.
Under a hysteresis law it is the switching state of the three phases, ahead of the dead-time stage, so
the dead time, the gate stage's guard and every override apply to it as to the compares.
``sw.hyst_active[AXIS]`` is high while the law latched with the last transfer is a hysteresis law
(PWM_CARRIER bit 21); it is low after reset.

In every law, each phase counts the cycles in which its switching state is high. At the end of each
``sample_event`` cycle the three counts (saturating at 65535) go to ``sw.ontime[AXIS][k]``, which
change in the following cycle and then hold until the next event. A count covers
the cycles from one sample event up to the cycle before the next. The axis clock must run for the count to
advance, and the counts restart at 0 in every cycle of the axis clock with ``cfg.axis_enable[AXIS]``
low or ``pm.parked`` high, so a count that spans a stop of the axis clock holds only cycles after it.

Each phase also counts the cycles in which its switching state is high and its start bit
(PWM_CARRIER [20:18]) is set, over every interval between two consecutive carrier points of the
sample mode, from a carrier point's cycle up to the cycle before the next, in every law and in
synchronous and asynchronous mode. A phase that has not started has both gates off, so it counts
nothing while the running flag is low or before its first whole pulse. The counts of the interval
ending at a carrier point are kept with that point's event while its delay runs. At the end of each
``sample_event`` cycle they go to ``sw.ontime_obs[AXIS][k]``, which changes in the following cycle and
holds until the next event. A carrier point that finds no free delay, or whose event is not given,
gives no new counts. Counts saturate at 65535, and a reset clears them. In every cycle of the axis
clock with ``cfg.axis_enable[AXIS]`` low or ``pm.parked`` high the counts are cleared, those kept
with an event included. An interval that spans a stop of the axis clock therefore counts only cycles
after it, and an event after a stop whose carrier point came before the axis clock ran again with the
axis enabled and not parked gives zeros. When two delays run out
together after a change of EVENT_DELAY, the one event takes the counts of one of the two points.

Changeover from hysteresis
--------------------------

The first job of PI or deadbeat after hysteresis starts from U, the last applied voltage of the axis.
The last hysteresis-reference job writes U as its hold voltage and sends the same voltage on ``vref``
as ``v_alpha`` and ``v_beta`` (see Hysteresis reference). The reference stage turns it into compares
like any voltage, and hysteresis takes them as its compares in use without applying them. The deadbeat
prediction assumes that U is applied from the carrier point that the job's samples represent to the
next, and the first PI job (a preload job) outputs U. The modulator therefore applies these compares
over that interval in place of the hysteresis states.

In the cycle before each carrier point of the sample mode that gives an event, the modulator takes the
law of that event's job: PRM_MODE.law of the shadow set (``cfg.prm_shadow``) when
``event.apply_next[AXIS]`` is high, and PRM_MODE.law of the active set otherwise. A changeover starts at
the end of the carrier-point cycle p when that law is LAW_PI or LAW_DEADBEAT and, in cycle p,
``running`` is high and is not being cleared and the law latched with the last transfer is LAW_HYST_VAR
or LAW_HYST_LIM. In asynchronous mode the job event takes the place of the carrier point. A changeover
under way is not started again.

Let t be the load-point cycle of the transfer that ends the changeover. The changeover covers cycles
p + 1 to t - 1, and is empty when compares of a compare law are transferred into cycle p + 1
(hysteresis then ends without a changeover). In these cycles every phase is switched by the carrier
against its compare in use, with the rules of Compares and gate requests and of Carrier for a
restart, and ``sw.state`` is not used. A transfer in the changeover is handled as follows:

* Compares of LAW_PI or LAW_DEADBEAT end it. They become targets and are taken by the rules of Load
  points, as between two transfers of a compare law, without the hold after a restart.
* Compares of a hysteresis law whose ``vref.valid`` came before any reference of a compare law since
  cycle p + 1 (a late hysteresis-reference job) become targets, are taken by the rules of Load points,
  and the changeover goes on.
* Compares of a hysteresis law written after a reference of a compare law since cycle p + 1 (a change
  back to hysteresis whose reference replaced the first compares of the compare law) end it, and the
  switching states are ``sw.state`` again from cycle t.

A phase ends a switching state in the changeover only when the gate request of that state is off or
has been on for at least MIN_PULSE cycles, MIN_PULSE being the value latched with the last transfer.
Until then it keeps the state and takes no target. After the changeover the rule stays in force for a
phase until it makes an edge that the rule did not delay, so a pulse that started late is not cut by
the compares that end the changeover. The last pulse of hysteresis is therefore at least MIN_PULSE
wide at the gate, whatever dead time it started with and however short the changeover, and so is
every pulse that the rule delayed. A request that is still off ends with no pulse.

``running`` being cleared (disable, park, a domain enable low, a trip release or a loss of lock) ends
the changeover and the rule above, and so does a core reset. A changeover started for the shadow set
ends at the end of the cycle in which that set is dropped before its apply (``event.apply_next[AXIS]``
falls while ``cfg.apply[AXIS]`` is low, as after a host reset), because the job of its carrier point
then runs under the hysteresis law. The rule above stays in force. The compares that set ``running``
again start the phases as in Gate enable, under the law they carry. A trip in the changeover leaves it
running while protection holds the gates. ``sw.hyst_active`` keeps its meaning (the law of the last
transfer), so the hysteresis path runs in the changeover with its last reference, unused, and stops
after the transfer that ends hysteresis (see Arming and inactive states). The on-time counts follow
the switching states as in every law.

Hysteresis ends without a changeover when ``running`` was low at the carrier point, and when the law
of the job changes after its carrier point, which the scheduler allows only while ``running`` is low
or the axis is tripped (see Preparation, banks and apply).

In a sample and load mode pair in which the compares of every job load at the carrier point after its
own (SMP_ZERO with LOAD_ZERO, SMP_PERIOD with LOAD_PERIOD, SMP_BOTH with LOAD_BOTH), with the same
sample mode, load mode, async_enable and PRM_PERIOD in the hysteresis set and the new set, with the job
event and every job inside one sample interval, and with the compares of the last hysteresis-reference
job ready before p (its write point is ``vref.valid``, ten cycles ahead of its compares, see Overruns),
the changeover covers the interval that the first job predicts over from cycle p + 1 with the compares
of that reference. The applied voltage then differs from U only as follows:

* The compares come from the reference stage, with its rounding, dead-time compensation and minimum
  pulse, as for a voltage of a compare law.
* U is V times the hold voltage as a fraction of the DC link at that job, while the compares hold the
  fraction at the present DC-link voltage. They agree while V holds.
* The first edge of a phase is delayed by less than its dead time plus MIN_PULSE (above), and each later
  edge by no more than the one before, so the on-time of each phase over the interval differs from that
  of its compare by less than its dead time plus MIN_PULSE. The mean phase voltage over the interval
  can therefore differ by up to that many cycles of V divided by the cycles of the interval.
* Cycle p carries the hysteresis state.

The slope of the currents changes at p, from that of the hysteresis switching to that of the held
voltage. With EVENT_DELAY at the group delay of the sample filter, p is the centre of the first job's
filter window, so its sample is offset by the slope change times the window's half moment (0.1 of
the change per sample interval with OSR 50, divider 20 and P 1000). The deadbeat law does not model
the filter, so this offset appears at the second sample after the change, as the slope change of
every deadbeat step appears at the third sample after the step.

In the other pairs, and in asynchronous mode, the first compares load inside the predicted interval or
the compares in use at p are older than U, as for every job of a compare law there.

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
     - [15:0], [16], [17], [20:18], [21], [22], [23]
     - carrier value; 1 on the rising half; running flag; phases started; hysteresis law in use; the
       shadow holds compares for a new PERIOD that wait for the zero vertex; changeover from
       hysteresis under way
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

PWM_COMPARE01 and PWM_COMPARE2 show a compare, and PWM_CARRIER [20:18] a phase start, from the cycle
after the phase takes it. The start bits clear when the running flag falls and hold while the axis
clock is stopped. PWM_COUNT [31:16] shows each lock-loss pulse from the cycle after it.

Reset
-----

A core reset restarts the carrier at PHASE with the active PRM_PERIOD, restarts the loop timer, drops
pending events (the first cycle after the reset is not a carrier point, even at PHASE = 0), empties
the shadow, sets every compare in use and target to 0, the switching states to 0 and the on-time
counts to 0, ends a changeover and clears the running flag. The modulator then needs fresh compares before
it requests any gate. A reset of the host alone changes the configuration words and the active set,
which take effect as listed above.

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
     - ``axis_enable``, ``safe_state``, ``rearm``, CFG words 32 to 39; drives STATUS words 24 to 31 and
       ``evt_trip``
   * - ``comp``
     - ``sid_comp_if.prot``
     - ``over_high``, ``under_low`` threshold flags of every channel
   * - ``fault``
     - ``sid_fault_if.prot``
     - stuck, missing clock, lock, encoder (levels); overrun, missed (pulses)
   * - ``gate``
     - ``sid_gate_if.prot``
     - ``request``, ``dead_high`` and ``dead_low`` of every axis from its modulator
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

The modulator forms both requests of a leg from one switching state, the high side only while the
state is high and the low side only while it is low (see Modulator, Compares and gate requests).
CAUSE_GATE_CONFLICT is therefore never live in the block as a whole. It is kept to guard the gate stage
against a faulty request from the modulator, and can be reached only by driving ``gate.request`` of
``sid_prot`` directly.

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
in ``gate_o`` for at least its dead time in the cycles up to t, counted up to 255. The dead time is
``gate.dead_high[n][k]`` for the high side and ``gate.dead_low[n][k]`` for the low side of leg k, as
driven in cycle t. Until then the gate stays off. A gate that is on stays on while its target is high.

These are the dead times that phase k of the modulator uses, or CFG_PWM_DEAD while the phase requests
nothing (see Modulator, Compares and gate requests). The guard therefore waits exactly as long as the
modulator and adds no delay to its requests, also while a new CFG_PWM_DEAD reaches the phases one at a
time with their compares. Every off-to-on gap at ``gate_o`` is at least the dead time in use by the
phase of the leg. The guard holds at every boundary of an override, so the high side that the modulator
requests when a trip is re-armed waits for the low side of the short, and under the low-side short each
low side turns on its low-side dead time after its high side went off, and a low side that is already
on stays on. A core reset clears the guard counts, so after it every turn-on waits its full dead time, and the
first cycle after the reset does not count toward it.

``trip.override[n]`` is high while the axis is tripped, disabled or parked, and ``trip.released[n]`` is
high in the first cycle in which override is low again.

Trip timing
-----------

A comparator flag that is high in cycle t (a register in the sigma-delta bank) latches its cause at the
end of t, and ``gate_o`` turns every high side of the axis off, and every gate under the all-off state,
from cycle t+2. That is three register stages and two cycles from the flag, inside the 10-cycle bound
from the filter output. Under the low-side short the low sides reach the safe state one low-side dead
time (``gate.dead_low``) after their high sides went off. A driver-fault pin adds the two synchronizer cycles.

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
     - tripped; override; safe state (1 low-side short), the stored one while tripped, 0 while not
       tripped; axes whose scope-all causes trip every axis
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
and clears the stored safe states, the dead-time guard counts and the trip counts. The trip that the
reset latches stores AX_CTRL.SAFE of the first cycle after the reset as its safe state. Every axis is
therefore tripped after a core reset until it is re-armed. A host reset alone clears AX_CTRL.ENABLE,
so every axis goes to all-off through the disable case, and any trip stays latched.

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
     - ``req_valid``, a pending CORDIC request, ``req_wake``, a request to be presented, and
       ``busy``, CORDIC work in hand
   * - ``clk_dp_o``
     - out
     - datapath clock
   * - ``clk_cordic_o``
     - out
     - CORDIC clock
   * - ``clk_axis_o[3:0]``
     - out
     - modulator domain clock of axis n (modulator and hysteresis path)
   * - ``clk_filter_o[3:0]``
     - out
     - filter domain clock of axis n (the filters of its four channels)
   * - ``clk_res_o``
     - out
     - resolver domain clock (``sid_rdc``)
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
     - ``angle.req_valid``, ``angle.req_wake`` or ``cordic_busy``
   * - ``en_axis[n]``
     - ``cfg.axis_enable[n]`` and the park state is not parked (see Park)
   * - ``en_filter[n]``
     - the ``en_axis[n]`` condition, or ``cfg.lend[n]`` and any bit of ``cfg.ch_enable[n]`` in every
       park state
   * - ``en_res``
     - any bit of ``cfg.res_on``, or ``res_busy``, in every park state; or, while ``parked`` is low,
       an axis with both ``cfg.sensorless[n]`` and ``cfg.axis_enable[n]`` set
   * - ``en_cap``
     - ``cap_busy`` and not ``parked``

The scheduler raises ``dp_request`` in the cycle of a slot's last input (see Loop scheduler, Ordering
and issue), and the angle unit raises ``req_wake`` in the cycle before it presents a CORDIC request
(see Angle, speed and CORDIC, Event angles and CORDIC requests). The datapath and CORDIC clocks
therefore already run when a slot is first ready or a request is first presented, and no work waits
for a clock start.

``isolate_dp`` is a register that takes the inverse of the ``en_dp`` condition, so it is low in exactly
the cycles in which ``en_dp`` is high, apart from each reset cycle and the cycle after it, where the
reset holds ``en_dp`` high. The datapath forces its multiplier operands to zero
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
       that cycle ``dp_request``, ``dp_busy``, ``angle.req_valid``, ``angle.busy``, ``cordic_busy``
       and ``res_work`` are all low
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

The entry waits until the datapath, the angle unit and the CORDIC are idle and the resolver unit has
no observer work, nor, while no resolver is on, any resolver work, so none of that work raises an
enable in park. The capture enable is cut by ``parked`` itself. An event that the modulator raised in the cycle before the entry
arrives in the first cycle of PARKED, and the scheduler and the angle unit start nothing for it. The
datapath is not clocked while parked because the scheduler raises no ``dp_request``. The CORDIC
enable follows its own condition in every state, and it is low in every cycle of PARKED, because
the angle unit and the CORDIC had no work at the entry and the angle unit takes none in park. The
capture enable is held low while ``parked`` is high, in PARKED and WAKE: no record arrives then, and the
capture buffer refuses window reads while parked, so only the encoder and register domains run in
park.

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
     - FILTER0 to FILTER3
     - ``en_filter[n]``
   * - 7
     - CAP
     - ``en_cap``
   * - 8 to 11
     - MOD0 to MOD3
     - ``en_axis[n]``
   * - 12
     - RES
     - ``en_res``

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
     - EN_FILTER, one bit per axis
   * - [10]
     - EN_CAP
   * - [11]
     - ISOLATE_DP
   * - [15:12]
     - EN_MOD, ``en_axis``, one bit per axis
   * - [16]
     - EN_RES
   * - [31:17]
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
that ``en_res`` is high in the cycle after a cycle with a resolver on or ``res_busy``, that
``en_filter[n]`` is high in the cycle after a cycle in which axis n lends with a channel enabled, that no
modulator domain is enabled without its filter domain, that the filter domain of an axis that does not
lend is low from the second cycle of PARKED on (with the same exception),
that ``en_dp`` is high in the cycle after ``dp_request`` or ``dp_busy``, that ``en_cordic`` is high in
the cycle after ``angle.req_valid``, ``angle.req_wake`` or ``cordic_busy``, that ``isolate_dp`` is the
inverse of ``en_dp`` in every cycle that neither is nor follows a reset cycle, that the axis enables and
``en_dp`` are low from the second cycle of PARKED on (unless a reset was asserted in the previous
cycle), that ``en_cordic`` is low in every cycle of PARKED with the same exception, that ``en_res`` is
low from the second cycle of PARKED on while no resolver has been on since the second cycle before
the first cycle of PARKED (with the same exception), that PARKED is entered only after a cycle in which
``angle.busy`` and ``res_work`` are low, that ``en_cap`` is low from the second cycle of ``parked`` on (with the same exception), that
``parked`` implies ``park_stop``, and that
``evt_parked`` pulses only on the entry to PARKED. It also states that ``en_res`` is high in the cycle
after a cycle with an enabled sensorless axis outside park, and low in a cycle without a reset when
the previous cycle had no reset, no resolver on, ``res_busy`` low and no enabled sensorless axis
outside park. A cycle counts as a reset cycle when ``rst_ni`` or ``presetn_i`` is low at the clock
edge that ends it, so a reset of a single cycle that is released at that edge is excused like a
longer one. The park properties treat the reset cycle in the same way.

Capture buffer
==============

The capture buffer (``sid_cap``) keeps the records of the selected axes in a ring of 256 slots of 128
bits (parameter ``DEPTH``, 256 in the block, 4 in the formal proof). The ring is one single-port memory behind ``sid_ram_sp``, which places four 256x32 macros side by
side on one address (in simulation, a behavioural model of the same macro). A trigger stops the ring
once a programmed number of records has followed it, so the ring then holds the history before the
trigger, and the host reads it through the capture window. The control logic runs on ``clk_i``; only
the memory runs on the gated capture clock.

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
   * - ``clk_cap_i``
     - in
     - gated capture clock, clock of the memory alone
   * - ``rst_ni``
     - in
     - core reset, synchronous, active low
   * - ``cfg``
     - ``sid_cfg_if.cap``
     - ``cap_ctrl``, ``cap_trigger_sw``, ``capture_select``; drives ``cap_status`` and
       ``evt_cap_triggered``
   * - ``pm``
     - ``sid_pm_if.cap``
     - ``parked``; drives ``cap_busy``, the clock request for the next cycle
   * - ``trip``
     - ``sid_trip_if.unit``
     - ``tripped``
   * - ``rec``
     - ``sid_record_if.cap``
     - records from the datapath
   * - ``bus``
     - ``sid_cap_bus_if.cap``
     - window reads from the host

``sid_cap_bus_if`` carries one window read at a time:

.. list-table::
   :header-rows: 1

   * - signal
     - direction
     - meaning
   * - ``read``
     - host to capture
     - one-cycle request; only while ``busy`` is low
   * - ``slot``, ``word``
     - host to capture
     - PADDR[11:4] and PADDR[3:2], taken with ``read``
   * - ``busy``
     - capture to host
     - a read is pending or answered in this cycle
   * - ``done``
     - capture to host
     - one-cycle answer
   * - ``error``, ``rdata``
     - capture to host
     - refusal, and the 32-bit word (zero with ``error``), valid with ``done``

Records
-------

The record format is given in the datapath section (Record). A record is taken in a cycle c in which
``rec.valid`` is high, the AX_CTRL.CAPTURE bit of its axis (record bits [97:96]) is set, the ring is in
RUN or POST, ``parked`` is low and no ARM pulse arrives. It is given the slot WPTR, WPTR advances by one
(modulo 256) at the end of cycle c, and WRAPPED is set when it passes from 255 to 0. The record is
written into the memory in cycle c+1. Every other record is dropped. The datapath holds ``rec.data``
from ``rec.valid`` until its next record, and its records are at least two cycles apart.

Ring states
-----------

CAP_CTRL.ARM (a write of 1) gives a pulse in the cycle after the write, which empties the ring (WPTR,
WRAPPED, TRIG_PTR, POST_LEFT and FAULT to 0) and puts it in RUN, whatever its state. A record in the
cycle of the pulse is dropped.

.. list-table::
   :header-rows: 1

   * - state
     - records
     - next state
   * - IDLE
     - dropped
     - RUN on ARM
   * - RUN
     - taken
     - POST on a trigger, or FROZEN on a trigger when POST_COUNT is 0
   * - POST
     - taken, each one decrements POST_LEFT
     - FROZEN at the end of the cycle of the record that brings POST_LEFT to 0
   * - FROZEN
     - dropped
     - RUN on ARM

A trigger is either of:

* the software trigger ``cfg.cap_trigger_sw``, a pulse in the cycle after a write of 1 to
  GLB_CMD.CAP_TRIGGER;
* a fault trigger while CAP_CTRL.FAULT_TRIGGER is set: a cycle in which ``trip.tripped[n]`` is high
  after a cycle in which it was low, for an axis n whose AX_CTRL.CAPTURE is set. This is the cycle in
  which protection signals the trip to AX_IRQ_STATUS.TRIP.

A trigger acts only in RUN and without an ARM pulse in its cycle. It sets TRIG_PTR to WPTR as it stands
at the end of the cycle, so a record taken in the trigger cycle counts as before the trigger, sets
FAULT when the fault trigger is among its causes, and loads POST_LEFT from CAP_CTRL.POST_COUNT as it
reads in the trigger cycle. Triggers in other states are ignored.

When the ring freezes, ``cfg.evt_cap_triggered`` pulses in the next cycle and sets
GLB_IRQ_STATUS.CAP_TRIGGERED, which drives ``irq_o[4]`` when enabled.

In a frozen ring the newest record is in slot WPTR - 1 and the oldest in slot WPTR when WRAPPED is set,
in slot 0 otherwise. The records after the trigger occupy slots TRIG_PTR to WPTR - 1 (none when
POST_COUNT is 0), and those before it run from the oldest up to TRIG_PTR - 1, at least
256 - POST_COUNT of them once the ring has wrapped.

Capture window
--------------

The window addresses the ring by slot, not by age, and is read-only:

.. list-table::
   :header-rows: 1

   * - address
     - content
   * - 0x2000 + 16 s + 4 k, s = 0..255, k = 0..3
     - record bits [32k+31:32k] of slot s

A write to the window, or an address with PADDR[1:0] not zero, answers PSLVERR with no wait state. Software finds
the oldest record, the trigger position and the newest record from CAP_STATUS as above.

A window read may be made in any state. While the ring runs, the slot can be overwritten by later
records, and a read returns the slot as it was at its memory read. The host requests the read on
``cap_bus`` in cycle r, the setup cycle of the transfer unless the buffer is still busy with a read
dropped by a host reset. The memory is read in r+1 unless a record is written then, in which case the
read takes the cycle after it. Because records are at least two cycles apart, a read waits for at
most one record write, and a record that arrives while the host reads is always written in the cycle
after it, neither dropped nor delayed. The capture buffer answers (``done``) in the cycle after the
memory read, and the host registers the answer and ends the transfer in the next cycle. The transfer
therefore has PREADY low up to r+2 and high in r+3, or high in r+4 when a record was taken in cycle r.
A read sees every record written before its memory read, so a read that waits for the write of its
own slot returns the new record.

The read answers PSLVERR, with PRDATA zero, when at its memory read the slot holds no record written
since the last ARM (the slot is not below WPTR and WRAPPED is clear), or when ``parked`` is high in the
cycle before it. A refused read does not access the memory. After a core reset and until records are
written after an ARM, every window read is refused.

If ``rst_ni`` is asserted in the setup cycle, the read is not requested and the transfer answers
PSLVERR at once. A core reset while the read waits drops it in the capture buffer, and the host ends
the transfer with PSLVERR in the next cycle. If ``presetn_i`` is asserted while the read waits, the
capture buffer still answers the dropped read and the host ignores that answer. The next window read,
whether the same transfer held in its access phase or a new one, is requested in the first cycle
after the reset in which ``busy`` is low.

Status
------

CAP_STATUS (0x024, RO, core) is driven from ``cfg.cap_status``:

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - [1:0]
     - STATE: 0 IDLE, 1 RUN, 2 POST, 3 FROZEN
   * - [2]
     - WRAPPED, the ring has passed slot 255 since the last ARM
   * - [3]
     - FAULT, the trigger included a fault trigger
   * - [7:4]
     - zero
   * - [15:8]
     - WPTR, the slot of the next record
   * - [23:16]
     - TRIG_PTR, the slot of the first record after the trigger
   * - [31:24]
     - POST_LEFT, records still to be written after the trigger

Power
-----

The capture clock runs only in cycles with a memory access: a record write or a memory read for the
host. The unit requests it one cycle ahead on ``pm.cap_busy``, which is high in a cycle in which a
record is taken, or in which a window read will read the memory in the next cycle. The power manager
registers it (``en_cap``), holds it low while parked and counts the enabled cycles in PM_COUNT[7]. Every
register of the unit is on ``clk_i``, so triggers, status and the answer to the host need no capture
clock.

Reset
-----

A core reset returns the ring to IDLE with every CAP_STATUS field zero, drops a record not yet written
and a pending window read (the host then ends the transfer with PSLVERR in the next cycle), and clears the trip history of
the fault trigger. The memory keeps its contents, but no slot is readable until it is written after a
new ARM. CAP_CTRL is a host register and keeps FAULT_TRIGGER and POST_COUNT. A transfer whose setup cycle is
the first cycle after a core reset reads CAP_STATUS as zero, has its window read refused with
PSLVERR, and has its ARM write taken.

A host reset alone does not reach the capture buffer: the state, the pointers and the ring are kept, and
a capture in progress continues. The host's reset clears CAP_CTRL, so a later trigger freezes the ring
at once (POST_COUNT 0) and the fault trigger is off, and it clears every AX_CTRL.CAPTURE bit, so no
record is taken until software selects axes again.

Assertions
----------

The bound checker ``sid_cap_checker`` states that records are never in consecutive cycles nor while
parked, that the host requests no read while ``busy`` is high, that a taken record is written in the
next cycle into the slot WPTR had, with no memory read in that cycle, that a read is pending in the
cycle after its request and answered in the cycle after a cycle without a record write, that one record
write delays a read by one cycle and never twice, that WPTR advances by exactly one per taken record and
otherwise moves only to 0 on ARM, that IDLE and FROZEN take no record and FROZEN is left only by ARM,
and that ``en_cap`` is high in every cycle with a memory access. It also states that the memory is
written only in the cycle after a taken record and with that record's data, that a ring frozen in two
consecutive cycles is not written in the second, that a host read accesses its own slot and a refused
read none, and that every memory access follows a cycle with ``cap_busy`` high outside park. The formal
proof ``cap-safety`` proves these properties, and the answers and CAP_STATUS against a reference
model, for every reachable state of a 4-slot ring.

Resolver interface
==================

An axis that drives no motor can lend its four channels to two resolvers, and a motor axis can then
take its rotor angle from one of them instead of its encoder or Hall sensors. One excitation serves
every resolver. The resolver unit (``sid_rdc``) generates the excitation, places the decimation marks
of the lent channels, demodulates their samples, tracks angle and speed per resolver with its own
vectoring CORDIC and a type-II loop, checks the signals, and hands each new angle to the angle unit,
which turns it into the electrical angle of the motor axis. The rest of the control path is unchanged:
the angle unit still delivers the electrical angle extrapolated to the sampling vertex and the speed.

Pair p (0 or 1) of a lending axis n is resolver r = 2n + p. It uses channels 4n + 2p (sine winding) and
4n + 2p + 1 (cosine winding). ``sid_rdc`` runs on the resolver domain's gated clock and is reset by
``rst_ni``.

Ports
-----

.. list-table:: ``sid_rdc``
   :header-rows: 1

   * - port
     - direction or modport
     - use
   * - ``clk_i``
     - in
     - resolver domain clock, ``clk_i`` gated by ``pm.en_res``
   * - ``rst_ni``
     - in
     - core reset, synchronous, active low
   * - ``res_exc_o``
     - out
     - excitation bit stream, a register
   * - ``res_exc_en_o``
     - out
     - excitation amplifier enable, a register
   * - ``cfg``
     - ``sid_cfg_if.rdc``
     - resolvers on, excitation set (shadow and active), amplitude, commit pending, per-resolver
       words, and the axes' ``sensorless`` and ``axis_enable``; drives ``res_apply``, the resolver status words, ``res_state``, ``evt_res_fault`` and
       ``evt_res_valid``. The host takes ``res_apply`` only while the commit is pending and ``rst_ni``
       is high
   * - ``pm``
     - ``sid_pm_if.rdc``
     - ``en_res``, ``parked`` and, for the bound checker only, ``park_stop``; drives ``res_busy`` and
       ``res_work``
   * - ``res``
     - ``sid_res_if.rdc``
     - modulator tick, divider, demodulation samples, rail and channel faults in; marks, tracking
       updates, angle-valid and fault levels out

The interface ``sid_res_if`` (instance ``res`` in ``sid_foc_top``) carries, per resolver r:

.. list-table::
   :header-rows: 1

   * - signal
     - from, to
     - meaning
   * - ``tick``
     - bank, ``sid_rdc``
     - high in every cycle with divider count K = 0 (the bank's tick)
   * - ``div``
     - bank, ``sid_rdc``
     - divider D in use
   * - ``valid[r]``
     - bank, ``sid_rdc``
     - one-cycle pulse: a forced decimation of the pair's two channels is out
   * - ``data_sin[r]``, ``data_cos[r]``
     - bank, ``sid_rdc``
     - the decimation's ``data`` of the sine and cosine channel, held until the next ``valid[r]``
   * - ``settled[r]``
     - bank, ``sid_rdc``
     - both channels settled at that decimation
   * - ``rail[r]``
     - bank, ``sid_rdc``
     - bit 0 sine, bit 1 cosine: the channel's raw value at that decimation was 0 or R^3; zero for a
       channel that was inactive at the decimation
   * - ``channel_fault[r]``
     - bank, ``sid_rdc``
     - level: a stuck flag of either channel, the lender's missing clock, or the pair's lock fault
   * - ``mark[r]``
     - ``sid_rdc``, bank
     - one-cycle pulse that forces a decimation of the pair
   * - ``update_valid``, ``update_res``
     - ``sid_rdc``, angle unit
     - one-cycle pulse: a tracking update of resolver ``update_res``
   * - ``update_angle``, ``update_speed``
     - ``sid_rdc``, angle unit
     - the corrected angle at the stamp and the speed, valid with ``update_valid``
   * - ``update_age``
     - ``sid_rdc``, angle unit
     - cycles from the stamp to the cycle of ``update_valid``, saturating at 65535
   * - ``angle_valid[r]``
     - ``sid_rdc``, angle unit
     - the resolver's VALID flag
   * - ``fault[r]``
     - ``sid_rdc``, angle unit
     - the resolver's fault level (see Checks and faults)

Lending and angle source
------------------------

Four fields of AX_CTRL control lending and the resolver source.

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - [11]
     - LEND
     - the axis lends its channels to resolvers 2n and 2n + 1
   * - [12]
     - RES_SOURCE
     - the axis takes its angle from a resolver (ANGLE_SRC is then ignored)
   * - [14:13]
     - LENDER
     - the lending axis of that resolver
   * - [15]
     - PAIR
     - the pair of that resolver

A resolver is *on* while its lender has LEND set and both channels of its pair are enabled in the
lender's CH_EN. The host computes ``cfg.res_on`` from its registers. A resolver's tracking runs while it
is on, whether or not a motor axis selects it and whether or not that axis is enabled.

A write to AX_CTRL of axis n is refused with PSLVERR, and changes nothing, when in its setup cycle:

* ENABLE is 1 in the setup cycle (the register, not the written value) and the write changes LEND,
  RES_SOURCE, LENDER or PAIR;
* the written ENABLE and the resulting LEND are both 1 (a lending axis cannot be enabled);
* the written ENABLE is 1 and LEND is 1 in the setup cycle (an axis that lends is stopped before it
  is enabled, so that its filters restart from a start strobe);
* the write sets LEND while two other axes lend (at most two axes lend, so at most four resolvers
  exist);
* the write clears LEND while another axis has RES_SOURCE set with LENDER n;
* the resulting RES_SOURCE is 1 and LENDER is n, or axis LENDER does not lend, or another axis has
  RES_SOURCE set with the same LENDER and PAIR.

A write that leaves LEND, RES_SOURCE, LENDER and PAIR unchanged is checked only against the second rule
and otherwise follows the rules of release 1.0, so ANGLE_SRC can still change while the axis runs and
a lending axis can never be enabled. A write with PSTRB byte 1 low leaves bits [15:8] unchanged and is checked
with their old values.

A lending axis is held disabled, its modulator domain is gated and its gates are all-off. Its channels
run while LEND is set and its filter domain is enabled, whatever ENABLE says. Their comparator filters
run, but their threshold flags and current signs are held low, so the thresholds of a lent channel are
unused. The stuck-bit, missing-clock and lock detectors stay active and report to the resolver through
``res.channel_fault``; they do not raise the lender's own trip causes. ``sample.valid`` of a lending
axis never pulses.

Excitation
----------

The excitation runs from the cycle after a resolver turns on (the first cycle with a bit of
``cfg.res_on`` set), or from the second cycle after it when the resolver domain's clock was stopped, to
the cycle in which the last one turns off (the first cycle with every bit
clear), so RUNNING in RES_STATE is "any resolver on" delayed by one cycle, or by two when the
resolver domain's clock was stopped, and a core reset clears it.
After a core reset with a resolver on, RUNNING is set from the second cycle after the reset. The phase
counter X counts clock cycles 0 to P - 1 and wraps,
P being the active RES_PERIOD, and X is 0 in the first running cycle. The excitation value in a cycle is

  v = AMPL x sin(2 pi X / P)

from a quarter-wave sine table of 512 points, with the phase rounded to 1/2048 turn, within 2^-9 of
full scale. AMPL is the RES_AMPL field taken as a fraction of full scale (``0x8000`` = 1.0) and clamped
to ``0x6666`` (0.8). The value is 0 in the first four running cycles while its pipeline fills, and a
new AMPL reaches it four cycles after the register changes. At every tick n in a running cycle a
second-order sigma-delta modulator makes one bit y(n), which is 1 when s2(n) >= 0, and updates
s1(n+1) = s1(n) + v(n) - Y(n) and s2(n+1) = s2(n) + s1(n+1) - Y(n), with Y = +2^15 for a 1 and -2^15
for a 0 and v in units of 2^-15 of full scale. The mean of the bit stream therefore follows v one tick
later. Both states are cleared while the excitation is stopped and saturate at 2^20 - 1 in magnitude.
The bit leaves on ``res_exc_o`` in the cycle after the tick and holds until the next one; 1 stands for
+1 and 0 for -1 of full scale. ``res_exc_en_o`` is 1 in exactly the running cycles. Both pins are 0 while the excitation
is stopped, during a core reset, and from the cycle after the last resolver turns off.

The cycle with X = floor(P/4) is a positive peak and the cycle with X = floor(P/4) + P/2 a negative
peak. For the DC-level check a negative peak follows the positive peak half a period before it.

Excitation set
--------------

The excitation set is RES_PERIOD and the eight RES_SET words (OSR and phase delay D of each resolver).
Software writes the shadow words and then RES_CMD.COMMIT. The commit write is refused with PSLVERR when,
in its setup cycle, the shadow set lies outside these ranges:

* PERIOD even, from 20000 to 80000 cycles (20 kHz down to 5 kHz);
* every OSR from 16 to 256;
* every 4 x D below PERIOD;
* every 3 x OSR x DIV at most PERIOD, DIV being REG_SDM_DIV clamped to 16..40, so that a mark comes
  within half a period of its stamp.

A write to a shadow word while the commit is pending is refused, and a commit write while it is pending
changes nothing, as for the parameter sets. A write to RES_CMD with COMMIT 0, or with PSTRB[0] low, is
no commit and is not checked. A commit write while the commit is pending is checked like any other,
against SDM_DIV of its setup cycle. While the excitation runs the set is applied at the next
positive peak. ``cfg.res_apply`` pulses in that cycle, the active words take the shadow values at its end,
and COMMIT clears. While no resolver is on, the host applies a pending commit itself, with the same
copy, in the cycle after the write's setup cycle or after the cycle in which the last resolver turned
off (``sid_rdc`` is then not clocked). The new set governs from the cycle after the apply. The apply cycle
(X = floor(P/4) of the old period) takes no stamp. In the cycle after it X = floor(P/4) of the new P,
and that cycle is the positive peak of the new set, so the peaks stay half a period apart and the new
OSR and D are used for every stamp from that peak on. A stamp taken before the apply keeps its mark
under the old set.
An apply keeps the tracking state and VALID of every resolver (see Tracking). The samples are unsettled
for three decimations after an OSR change or a lost lock and are skipped without losing time.

The decimation of a pair locks when half the excitation period is a whole number of OSR x D clock
cycles. The table gives the settings that lock and pass the ranges above.

.. list-table::
   :header-rows: 1

   * - excitation
     - PERIOD
     - divider: OSR
   * - 5 kHz
     - 80000
     - 16: 20, 25, 50, 100, 125, 250. 20: 16, 20, 25, 40, 50, 80, 100, 125, 200, 250. 25: 16, 20, 25,
       32, 40, 50, 64, 80, 100, 160, 200. 32: 25, 50, 125, 250. 40: 20, 25, 40, 50, 100, 125, 200, 250
   * - 10 kHz
     - 40000
     - 16: 25, 50, 125, 250. 20: 20, 25, 40, 50, 100, 125, 200, 250. 25: 16, 20, 25, 32, 40, 50, 80,
       100, 160, 200. 32: 25, 125. 40: 20, 25, 50, 100, 125, 250
   * - 20 kHz
     - 20000
     - 16: 25, 125. 20: 20, 25, 50, 100, 125, 250. 25: 16, 20, 25, 40, 50, 80, 100, 200. 40: 25, 50, 125

Demodulation
------------

The windings return the excitation delayed by the phase shift of the amplifier, the resolver and the
cables, which software measures and programs as D in cycles. For each peak at cycle k the stamp of
resolver r is cycle s = k + D, the centre of its demodulation window. A resolver takes the stamps of the
peaks in cycles in which it is on, the cycle of its turn-on included. A peak before the turn-on gives
no stamp and no mark, even when k + D falls after the turn-on, so the first stamp of a resolver is that
of the first peak at or after the cycle in which it turned on. The mark comes the data filter's
group delay later, in cycle

  s + G, G = floor(3 x OSR x DIV / 2)

with OSR and D of the resolver's active set and DIV the divider in use at the stamp. ``res.mark[r]``
pulses in that cycle for every resolver that is on. The bank treats a mark of a lending axis's pair
exactly as it treats a sample event of a motor axis, per pair: each pair of a lending axis has its own
decimation counter with the OSR of its resolver (RES_SET, not SDM_FILTER), its own pending flag, lock,
settling count, LOSS_RUN and lock fault (with the lender's LOCK_LIMIT), and its decimations at a mark
are output on ``res.valid[r]`` in the cycle in which a sample event's would be on ``sample.valid``.

A resolver has at most one stamp whose mark is due. A stamp that comes before the due mark of its
resolver, which only an apply that shortens D can bring about, is skipped. No mark is placed for it,
and the earlier mark keeps its timing. A mark in the cycle of the next stamp is no longer due, so that
stamp takes its own mark. This is the case at every stamp when 3 x OSR x DIV equals PERIOD.

Each sample is multiplied by the sign of its peak: S = data_sin and C = data_cos at a positive peak,
S = -data_sin and C = -data_cos at a negative peak. With a healthy resolver S = A sin(psi) and
C = A cos(psi), A being the same for both.

Tracking
--------

``sid_rdc`` serves the samples of its resolvers and the entries of its observer slots (see Sensorless
observer) from a queue of eight, in the order of arrival, lower source first within one cycle
(resolvers are sources 0 to 7, observer slot s is source 8 + s). The queue holds at most one waiting
entry per source. At most one sample of a resolver is in flight, because its marks are half a period
apart. A sample that is not settled is a skip: it is served without an update, and
the last used stamp stays. A settled sample is an update:

* The vectoring CORDIC gives psi = atan2(S, C) as an unsigned fraction of a turn, within 2^-19 turn
  when M >= 2^12, and the magnitude M = sqrt(S^2 + C^2) within 2^-12 of M plus 4.
* Prediction. With dt the cycles from the last used stamp to this stamp (saturating at 2^24 - 1),
  theta_p = theta + floor(omega x dt / 2^8) mod 2^32. The unit checks one source per cycle in turn,
  source s in every cycle c after a core reset with c mod 12 = s (c = 0 in the first cycle after the
  reset), and marks it stale when its last used stamp lies 2^24 cycles or more before cycle c. The
  next update of a stale source takes dt = 2^24 - 1, also when its own stamp lies less than 2^24
  cycles after the last used stamp. The mark is read when the job loads the tracking state of its
  source, two cycles after the job starts, so the check in cycle c sets dt = 2^24 - 1 for a job of
  that source that starts in cycle c - 1 or later. An update clears the mark, also when a check
  marks the source while its job is running.

Source codes are four bits wide, and only codes 0 to 11 name a source. Every read of per-source state
by a source code is guarded, so a code of 12 or more reads as a source that is off: such a queue
entry starts no job and is dropped, a running job of such a code gives no serve pulse and no update,
the stale check finds it not stale, and the engine keeps its loaded tracking state and dt. The design
never forms such a code.
* Error. e = psi - theta_p, taken as a signed 32-bit number (mod 2^32).
* Correction. theta' = theta_p + floor(e x KP_MANT / 2^(16 + KP_SHIFT)) mod 2^32 and
  omega' = omega + floor(e x KI_MANT / 2^(16 + KI_SHIFT)), saturated to -(2^31 - 1)..2^31 - 1.

theta is the resolver angle as an unsigned fraction of a turn (2^-32 turn) and omega the speed in the
angle unit's format (signed, 2^-40 turn per cycle). The first update after a restart initializes the
loop: theta' = psi, omega' = 0 and e = 0. Every update hands ``theta'``, ``omega'`` and the age of the stamp
to the angle unit on ``res.update_valid`` and becomes the last used stamp.

Against a double-precision evaluation of the same steps from the same samples and states, psi and
theta' agree within 2 LSB of 2^-16 turn and omega' within 2 LSB of 2^-32 turn per cycle for a KI gain KI_MANT x 2^-(16 + KI_SHIFT) up to
2^-4 (the psi error reaches omega' scaled by that gain).

An update job occupies the tracking engine for 31 cycles and a skip for one. The job of an entry
starts in the first cycle after its arrival in which every entry ahead of it has started and the
engine is free, which includes the last cycle of the job before it. A waiting entry whose source is
off in that cycle is dropped instead. The update leaves on ``res.update_valid`` 32 cycles after the
start of its job, so 33 cycles after its ``res.valid`` or ``obs.valid`` when nothing waits ahead of
it, and one cycle more for each skip ahead of it. The angle unit therefore holds the new angle at
most 48 cycles after the filter outputs of a lone resolver (budget 44 cycles to the update). When four
resolver samples arrive together, the update of the last is out 126 cycles after their ``res.valid``,
and an observer entry that arrives with them 157 cycles after its ``obs.valid`` (budget 196 for
both). An entry waits behind at most seven entries and one job, so every entry is served within 280
cycles of its arrival. The lending rules allow at most four resolvers, and at most two of the other
axes then run sensorless, so at most six sources are active and every update comes within 218 cycles.
While no observer entry waits, every resolver update comes at most 196 cycles after its
``res.valid`` as before. Every ``res.valid`` of a resolver that is on is served exactly once, as an
update or a skip, in the order of arrival. A source that turns off while its entry is queued drops the
entry. A job whose source turns off while it runs, up to the cycle of its update, runs to its end and
gives no update, and the next entry starts then.

Angle valid and acquisition
---------------------------

Each resolver is off, acquiring or valid. It starts acquiring when it turns on, after a core reset and
after every fault; it then counts its updates (UPDATES) and its run of good updates, an update being
good when neither magnitude check fails and, with ERR_LIMIT not 0, \|e\| < ERR_LIMIT x 2^16. VALID is
set at the update that makes the run reach VALID_COUNT (0 acts as 1). An apply of the excitation set
and a skip leave the state, the counts and VALID unchanged. A resolver that turns off clears VALID with
no fault. ``cfg.evt_res_valid[r]`` pulses in the first cycle in which VALID shows its new value, the
cycle after the update, channel fault or turn-off that changed it. A core reset clears VALID without
an ``evt_res_valid`` pulse.

When ACQ_LIMIT is not 0 and an update leaves UPDATES at ACQ_LIMIT or more while VALID is 0, the
acquisition has timed out: that is a fault (ACQ). ACQ is judged on the VALID that the run of good updates
gives, before a failing check of the same update clears it, so a valid resolver never raises ACQ.

Checks and faults
-----------------

Each update makes these checks. A limit of 0 disables its check.

.. list-table::
   :header-rows: 1

   * - fault bit
     - check
   * - 0 MAG_LOW
     - floor(M / 2^8) < MAG_MIN (lost excitation, open winding)
   * - 1 MAG_HIGH
     - MAG_MAX not 0 and floor(M / 2^8) > MAG_MAX (clipping)
   * - 2 RAIL
     - RAIL_CHECK set and either channel's raw value at a rail (``res.rail``)
   * - 3 DC
     - at an update of a negative peak whose preceding positive peak was an update: for either channel,
       dc = floor((x_pos + x_neg) / 2) with x the channel's ``data`` at the two marks, and
       \|dc\| > DC_LIMIT x 2^8
   * - 4 TRACK
     - VALID and \|e\| >= ERR_LIMIT x 2^16
   * - 5 SPEED
     - SPEED_MAX not 0 and \|omega'\| > SPEED_MAX
   * - 6 ACQ
     - the acquisition timed out (above)
   * - 7 CHANNEL
     - ``res.channel_fault[r]``, checked in every cycle while the resolver is on

The mean of two opposite peaks also holds the change of the winding signal over half a period, so a
turning rotor gives a healthy resolver a DC level of about A pi f_r / f_exc \|cos psi\| (f_r its turns
per second, f_exc the excitation frequency). DC_LIMIT must lie above it at the highest speed: at OSR
100, 20 kHz and 400 turns/s this is about 23 units. The open-winding checks rely on the board. The front end must bias an open winding to a level outside
the normal signal range, so that its channel's raw value sits at a rail or its DC level leaves the
window. With the sine winding open at resolver angle 0 the magnitude can stay in its window, and the
DC level (the winding signal cancels in the mean of two opposite peaks) or the rail decides.

Each check decides at an update, so within one excitation period. A failing check raises its bits on
``cfg.evt_res_fault[r]`` for one cycle, in the cycle after the update (for CHANNEL, in the cycle after
the channel fault rises), restarts the acquisition (VALID is cleared and the next update
initializes the loop), and raises the fault level ``res.fault[r]``. The level is high from the cycle
after that update until the cycle after the next update at which no check fails, and in every cycle in
which the channel fault is present. While the channel fault is present the acquisition restarts in
every cycle. CHANNEL is raised on ``cfg.evt_res_fault`` one cycle after the channel fault appears, and
in the bits of every update made while it is present. A channel fault that is present in the cycle in
which its resolver turns on, or in the first cycle after a core reset, appears in that cycle. A
resolver that is off has no fault level: ``res.fault[r]`` is 0 in every cycle in which
``cfg.res_on[r]`` is 0, the cycle of the turn-off included. After a DC fault the update that ends the level must also be a
negative-peak update whose DC check is made (its preceding positive peak was an update) and passes, so
the level stays high over the positive-peak update that follows, over skips and over negative-peak
updates without a pair. One open winding therefore gives one trip, and a re-arm in the half period
after a positive-peak update does not release the axis. A DC_LIMIT of 0 makes the next DC check pass.
A turn-off and a core reset clear the level.

The host keeps RES_FAULT[r], a write-one-to-clear register that collects the bits of
``cfg.evt_res_fault[r]``, and sets GLB_IRQ_STATUS.RES_FAULT at every such event and
GLB_IRQ_STATUS.RES_VALID at every ``cfg.evt_res_valid`` pulse.

The angle unit raises ``fault.encoder[n]`` of a motor axis with RES_SOURCE from the fault level of its
resolver, so protection treats a resolver fault as the axis's position-sensor fault (CAUSE_ENCODER,
with its enable and scope). A re-arm clears the cause once the level is low. The scheduler issues no
job of the axis until the resolver is valid again, so after a re-arm the resolver must reacquire before
the gates switch.

Resolver source in the angle unit
---------------------------------

A motor axis with RES_SOURCE takes the updates of resolver r = 2 LENDER + PAIR. The ratio of motor to
resolver pole pairs is POLE_PAIRS (ENC_POLES) and the offset OFFSET (ENC_OFFSET), the electrical angle
at resolver angle 0. For an update in cycle u with angle theta', speed omega' and age a, the stamp is
ts = u - a, and from cycle u + 4 on the unit's live angle and speed are

  theta(t) = POLE_PAIRS x theta' + OFFSET + floor(omega_e x (t - ts) / 2^8) mod 2^32,
  omega_e = POLE_PAIRS x omega', saturated to -(2^31 - 1)..2^31 - 1,

kept as a 40-bit angle that advances by omega_e every cycle until the next update. ``angle.omega[n]`` is
omega_e. The vertex and output angles are formed as for the encoder with L = 0, because theta(t)
already stands for cycle t:

  VERTEX = theta + floor((omega x (0 - DELAY) + 128) / 2^8), OUT = theta + floor((omega x ADVANCE + 128) / 2^8).

``angle.valid[n]`` is 1 for an encoder or Hall axis. For a resolver-source axis it is 1 while the
resolver is on with ``res.angle_valid`` set, POLE_PAIRS is not 0 and the axis holds an update taken
since its angle last restarted. It follows these conditions one cycle later and rises at the
earliest in cycle u + 4 of the first update that the axis takes. Every bit of ``angle.valid`` is low
from the first clock edge of a core reset to the end of the first cycle after it. A core reset also
drops the update that a resolver-source axis holds, so its ``angle.valid`` stays low until the first
update that the axis takes after the reset.

The angle of a resolver-source axis restarts when RES_SOURCE is set, when LENDER or PAIR changes,
and in every cycle in which its resolver is off or ``res.fault`` of its resolver is high. A restart
sets the angle to OFFSET and the speed to 0 from the next cycle and drops every update of an earlier
cycle that has not yet been shown. Because the fault level rises in the cycle after an update whose
checks failed, that update is never shown, and the first update after the restart is taken.

OFFSET is held inside the 40-bit angle, so a change of OFFSET moves theta two cycles later without a
restart. POLE_PAIRS is taken in the cycle of each update and governs from the next update. The unit
takes one update per cycle. Should two axes select one resolver, the lower axis takes its updates.

ENC_THETA and ENC_OMEGA show theta and omega_e, ENC_FLAGS.READY shows ``angle.valid`` and CFG_ERROR
is set when POLE_PAIRS is 0. The other status fields keep their encoder meaning, because the encoder
tracking of the axis continues. ``fault.encoder[n]`` of a resolver-source axis is the fault level of
its resolver while the resolver is on, in the same cycle, and the encoder flags do not reach it.

A slot checked while ``angle.valid`` is low is a gate skip. It is counted in SCHED_GATE_SKIPS and does
not count toward MISSED_LIMIT. The gates stay all-off until the first job after the resolver is valid,
and that job carries ``restart``. Software should still enable such an axis once RES_STATE shows the
resolver valid.

Power
-----

Each axis domain is split in two behind its own clock gates. The filter domain holds the filters of the
axis's four channels and the modulator domain its modulator and hysteresis path. The resolver domain
holds ``sid_rdc``.

.. list-table::
   :header-rows: 1

   * - enable
     - condition
   * - ``en_filter[n]``
     - ``cfg.axis_enable[n]`` and not parked, or LEND of axis n with any channel enabled (also while
       parked)
   * - ``en_axis[n]`` (modulator domain)
     - ``cfg.axis_enable[n]`` and not parked, as in release 1.0
   * - ``en_res``
     - any resolver on, or ``res_busy``, in every park state; or, while ``parked`` is low, an axis with
       both ``cfg.sensorless[n]`` and ``cfg.axis_enable[n]`` set

``res_busy`` is high while ``sid_rdc`` holds a queued entry, a job in progress or its update cycle,
and, while no resolver is on, until a VALID cleared by the turn-off and its ``evt_res_valid`` pulse
have been clocked, that is in the cycle in which the last resolver turns off and in the next one. A
job whose source turns off runs to its end without an update. Observer slots add nothing to
``res_busy``. A slot stops in the first cycle in which its axis is not sensorless, enabled and
unparked. ``en_res`` is still high in that cycle from the cycle before, and the slot's VALID clears
at the clock edge that ends it.

``res_work`` is high while ``sid_rdc`` has work that the park entry waits for: an entry on ``obs``
in that cycle, or an observer entry queued, in a job (also one dropped because its slot stopped) or
in its update cycle. While no resolver is on, any queued sample, job in progress or update cycle
counts too, a job dropped by a turn-off included. Resolver work does not count while a resolver is
on, because the resolver domain runs in park anyway. The power manager enters park only in a cycle
in which ``res_work`` is low. The observer slots then stop in the first cycle of PARKED, so with no
resolver on since the second cycle before the first cycle of PARKED the resolver domain is enabled in
no cycle of PARKED after the first. Resolver tracking
is position tracking, so in park the resolver domain and the filter domains of lending axes stay
enabled beside the encoder and register domains, and nothing else. Every enable is high during either
reset. The counters PM_COUNT[3..6] count the filter domains, PM_COUNT[8..11] the modulator domains and
PM_COUNT[12] the resolver domain.

Registers
---------

.. list-table:: global resolver registers
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x080
     - RES_PERIOD
     - RW, shadow
     - 40000
     - [16:0] PERIOD, excitation period in cycles
   * - 0x084
     - RES_AMPL
     - RW
     - 0
     - [15:0] AMPL, excitation amplitude, used from the next tick
   * - 0x088
     - RES_CMD
     - RW, core
     - 0
     - [0] COMMIT: writing 1 requests the shadow excitation set to be applied; reads 1 while pending
   * - 0x08C
     - RES_PERIOD_ACTIVE
     - RO
     - 40000
     - [16:0] active PERIOD
   * - 0x090
     - RES_STATE
     - RO, core
     - \-
     - [7:0] ON per resolver, [15:8] VALID per resolver, [16] RUNNING
   * - 0x0A0 + 4r
     - RES_SET[r], r = 0..7
     - RW, shadow
     - 0x000000FA
     - [8:0] OSR, [31:16] D, phase delay in cycles
   * - 0x0C0 + 4r
     - RES_SET_ACTIVE[r]
     - RO
     - 0x000000FA
     - active RES_SET[r]

Resolver r has a block of sixteen words at 0x800 + 0x40 r.

.. list-table:: resolver block
   :header-rows: 1

   * - word
     - name
     - access
     - fields
   * - 0
     - RES_KP
     - RW
     - [15:0] KP_MANT, [20:16] KP_SHIFT
   * - 1
     - RES_KI
     - RW
     - [15:0] KI_MANT, [20:16] KI_SHIFT
   * - 2
     - RES_MAG
     - RW
     - [15:0] MAG_MIN, [31:16] MAG_MAX, in units of 2^8 sample LSB
   * - 3
     - RES_DC
     - RW
     - [15:0] DC_LIMIT, in units of 2^8 sample LSB; [16] RAIL_CHECK
   * - 4
     - RES_TRACK
     - RW
     - [15:0] ERR_LIMIT, in units of 2^-16 turn; [23:16] VALID_COUNT
   * - 5
     - RES_ACQ
     - RW
     - [15:0] ACQ_LIMIT, updates
   * - 6
     - RES_SPEED_MAX
     - RW
     - [31:0] SPEED_MAX, unsigned, 2^-40 turn per cycle
   * - 8
     - RES_ANGLE
     - RO, core
     - theta' of the last update
   * - 9
     - RES_SPEED
     - RO, core
     - omega' of the last update
   * - 10
     - RES_PSI
     - RO, core
     - psi of the last update
   * - 11
     - RES_MAG_ST
     - RO, core
     - [24:0] M of the last update
   * - 12
     - RES_ERROR
     - RO, core
     - e of the last update, signed
   * - 13
     - RES_FLAGS
     - RO, core
     - [0] ON, [1] VALID, [2] SETTLED (last sample), [3] ACQUIRING, [4] FAULT (the level),
       [15:8] the fault bits of the last update and the live channel fault, [31:16] UPDATES since the
       last restart, saturating
   * - 14
     - RES_DC_ST
     - RO, core
     - [15:0] dc of the sine channel, [31:16] dc of the cosine channel, floor(dc / 2^8), signed,
       from the last DC check
   * - 15
     - RES_FAULT
     - W1C
     - [7:0] fault bits seen since the last clear

Words 0 to 6 and RES_FAULT reset to 0 with the host; word 7 is reserved: it reads zero and ignores writes, which complete normally. Words 8 to 12
and 14 read zero after a core reset until the first update, and RES_FLAGS shows the live ON, ACQUIRING
and FAULT bits. RES_DC_ST is written at every update of a negative peak that follows a positive
update, whatever DC_LIMIT, and each half saturates to -32768..32767. Words 8 to 14 show an update from
the cycle after its ``res.update_valid``. A skip changes only SETTLED, which reads 0 by the cycle after
the next update or 200 cycles after the skip's ``res.valid``. The bits ON, VALID, ACQUIRING and FAULT
of RES_FLAGS are live: in every cycle they show ``cfg.res_on[r]``, ``res.angle_valid[r]``, ON and not
VALID, and ``res.fault[r]``. Bit 15 is set by the CHANNEL bit of the last update and, while the
resolver is on, by the channel fault of the same cycle. Offsets 0x0A0 to 0x0DF outside the words above,
0x094 to 0x09F, 0x0E0 to 0x7FF and 0xB00 to 0xFFF are unmapped, and 0xA00 to 0xAFF hold the observer
slot blocks (see Sensorless observer).

Resets
------

A core reset stops the excitation (both pins 0 from the first reset edge), returns every resolver to
acquiring with no update (VALID 0, fault level 0), clears RES_CMD.COMMIT and empties the queue. The
lending settings, the angle sources, the shadow and active excitation sets, the amplitude and the
resolver words are host registers and are kept, so the excitation restarts with X = 0 in the second cycle
after the reset when a resolver is on (the first running cycle), and every resolver reacquires. The bank's lent channels restart
from their start strobe like every channel after a core reset.

A host reset returns every resolver register to its reset value: LEND, RES_SOURCE, LENDER and PAIR
clear, so every resolver turns off and the excitation stops; both sets return to their reset values and
a pending commit is dropped. ``sid_rdc`` sees its resolvers turn off and drops their state.

An access in the first cycle after either reset follows the host section: after a core reset RES_STATE
shows ON as soon as a resolver is on and RUNNING from the next cycle, and the resolver status words
read zero except the live bits of RES_FLAGS (ON, VALID, ACQUIRING, FAULT and the channel bit); after a
host reset every resolver register reads its reset value.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - shadow write and the apply of a pending excitation commit
     - the write answers PSLVERR while the commit is pending in its setup cycle
   * - commit write and the apply of an earlier excitation commit
     - the copy happens and the new commit stays pending, of the same shadow set
   * - core reset and the host's own apply of a pending excitation commit
     - the core reset wins: the commit is cleared and the active set is kept, also when the reset
       falls in the answer cycle of the commit write
   * - two AX_CTRL writes that together would break a lending rule
     - the transfers are taken one at a time, so the second is checked against the first's result
   * - a resolver turns off while its sample is queued
     - the sample is dropped and no update is given
   * - mark of a stamp from before an apply
     - the mark keeps its old timing
   * - stamp of the new set while a mark of the old set is still due
     - the new stamp is skipped and the old mark comes at its time; a stamp in the cycle of the old
       mark is taken
   * - a failing check and the change to VALID in one update
     - the fault wins: VALID is cleared
   * - channel fault and an update in the same cycle
     - both act; the fault level is high
   * - a resolver turns off in the cycle of its update
     - no update is given

Assertions
----------

The bound checker ``sid_rdc_checker`` states, for the twelve sources and the queue of eight, that a
job starts only for a waiting entry, that every entry whose job has started is served exactly once
unless its source turns off, that an observer entry that finds one of its slot waiting replaces it
and a resolver sample never does, that the entries of a source are served in their order, that each
is served within 280 cycles of its arrival (DEPTH x (L + 1) + L + 2 with DEPTH 8 and L = 30), that
an update goes to a source that is on, that the queue never overflows, that pending work holds
``res_busy``, that ``res_work`` is exactly the work described under Power, that a stopped observer
slot shows no VALID after its next clocked edge, and that the excitation pins are 0 while no resolver
is on. It also states that the
source of the queue head while the queue holds an entry, the source of a running job, the source of
a serve pulse and the source of the stale check are below 12. The bound checker
``sid_host_checker`` states that no lending axis is enabled, that at most two axes lend, that every
resolver-source axis names another axis that lends and no resolver is taken twice, and that the range
check of the excitation set is current whenever a commit is decided. The same service
properties are proved by SymbiYosys (``make formal-rdc-service``) on the service and queue
submodule ``sid_rdc_service`` at a reduced size (four resolver sources, four observer sources, a
queue of four, 4-step jobs, at most four sources on) by k-induction at depth 6: a job starts only
for a waiting entry, every entry is served exactly once unless a newer entry of its slot replaces it
or its source turns off, it is held in exactly one place (queue slot, job or serve pulse) with its
own stamp, sign and settled flag, the entries keep the order of their places in the queue (lower
source first within a cycle) and so the order of arrival per source, every entry is served within
DEPTH x (L + 1) + L + 2 cycles of taking its place (21 cycles at the proved size, 280 at the real
one), a queue slot takes at most one entry and no entry is lost to a full queue.

Sensorless observer
===================

A motor axis can run without a position sensor. Its angle then comes from the back EMF, which an
observer in the datapath estimates from the measured currents and the applied voltage. The feature
adds no unit and no pin. An observer segment joins the PI, deadbeat and hysteresis-reference programs
of the datapath, the resolver unit tracks the estimated EMF in four observer slots beside its eight
resolvers, and the angle unit turns the tracked EMF angle into the rotor angle and runs a start-up and
handover mode machine. Observer slot s serves axis s. The scheduler, the CORDIC, the modulator and
protection keep their timing.

An axis is sensorless while AX_CTRL.SENSORLESS is set. RES_SOURCE and ANGLE_SRC are then ignored. The
encoder tracking of the axis continues, but its flags do not reach the axis's position-sensor cause.

Interfaces
----------

The units exchange these signals for the feature, in addition to those of the earlier sections.

.. list-table::
   :header-rows: 1

   * - signal
     - from, to
     - meaning
   * - ``cfg.sensorless[n]``
     - host, scheduler, angle unit, power manager
     - AX_CTRL.SENSORLESS of axis n
   * - ``cfg.sl_cfg[n][w]``, ``cfg.sl_status[n][w]``
     - host and angle unit
     - the sensorless words of axis n (see Registers)
   * - ``cfg.obs_cfg[s][w]``, ``cfg.obs_status[s][w]``
     - host and ``sid_rdc``
     - the words of observer slot s, laid out as the resolver words
   * - ``cfg.evt_sl_mode[n]``, ``cfg.evt_sl_lost[n]``
     - angle unit, host
     - one-cycle pulses: a mode change, an entry into LOST
   * - ``obs.valid``, ``obs.axis``
     - datapath, ``sid_rdc``
     - one-cycle pulse: an observer entry of axis ``obs.axis``
   * - ``obs.e_alpha``, ``obs.e_beta``
     - datapath, ``sid_rdc``
     - the entry's EMF e_out, signed 32 bits with 26 fraction bits, per unit, valid with ``obs.valid``
   * - ``obs.age``
     - datapath, ``sid_rdc``
     - cycles from the window centre of the job's samples to the cycle of ``obs.valid``, saturating at
       65535
   * - ``res.update_obs``
     - ``sid_rdc``, angle unit
     - the update on ``res.update_valid`` is of observer slot ``res.update_res[1:0]``
   * - ``res.obs_valid[s]``
     - ``sid_rdc``, angle unit
     - VALID of observer slot s
   * - ``res.obs_run[s]``
     - angle unit, ``sid_rdc``
     - the angle unit runs the slot; the slot runs while this bit, ``cfg.sensorless[s]`` and
       ``cfg.axis_enable[s]`` are high and ``parked`` is low, and is held restarted otherwise
   * - ``angle.omega_obs[n]``
     - angle unit, scheduler
     - w_obs, the tracked speed of the observer slot of a sensorless axis, 0 for any other axis
   * - ``job.observe``, ``job.reseed``, ``job.omega_obs``, ``job.age``, ``job.ontime_obs[k]``
     - scheduler, datapath
     - see Scheduler
   * - ``sw.ontime_obs[n][k]``
     - modulator, scheduler
     - the observer on-times of phase k (see Modulator)

The instance ``obs`` (``sid_obs_if``) joins the datapath and the resolver unit in ``sid_foc_top``.

Model
-----

J is the quarter turn in the positive direction, J (x, y) = (-y, x). In the stationary frame the
extended back EMF of a salient machine is a vector a quarter turn ahead of the d axis in the
direction of rotation:

  v = R i + Ld di/dt - w (Ld - Lq) J i + e,  e = E (-sin theta, cos theta),
  E = w ((Ld - Lq) i_d + psi) - (Ld - Lq) di_q/dt

with w the electrical speed. For Ld = Lq this is the ordinary back EMF w psi. The observer of an
axis keeps three states in alpha and beta, each signed 32 bits with 26 fraction bits: the estimated
current i_hat, the estimated EMF e_hat and the measured current of its previous job, i_prev.

Observer segment
----------------

A control job with ``job.observe`` set (a sensorless axis with fresh samples, see Scheduler) runs
the observer in its program, on the values the program already forms, with T = Ts, a = Ts / Ld (bank
word 0), b = R Ts / Ld, c = (Ld - Lq) Ts / Ld (bank word 16) and the gains G1 and G2
(``PRM_OBS_G1`` and ``PRM_OBS_G2``) of the active set:

1. Measured current. In the PI and deadbeat programs, i[k] is the job's Clarke current (i_alpha,
   i_beta) less the filter-share correction of the deadbeat law turned back into alpha and beta with
   the Park pair:

     i[k] = (i_alpha, i_beta) - s Rot(theta_park) ((Ts / Ld) (U_d - P_d), (Ts / Lq) (U_q - P_q))

   with s the filter share of ``PRM_VLIMIT`` and U and P as read by the job. The hysteresis-reference
   program takes the Clarke current as it is, because no voltage step loads at the vertex under
   hysteresis.
2. Voltage of the interval between the window centres of samples k - 1 and k, from the observer
   on-times t_j = ``job.ontime_obs[j]``: d_j = t_j / N (1 / N is bank word 13) and
   v = V (c1 d_0 - c2 (d_1 + d_2), c3 (d_1 - d_2)), with V the guarded DC-link voltage of the job
   and the Clarke constants of PI step 3.
3. Turn of one interval: phi = w_obs T, with w_obs = W omega_obs from ``PRM_WSCALE``, omega_obs =
   ``job.omega_obs`` / 2^40 turns per cycle, and T = ``PRM_TS``.
4. Prediction: i_pred = i_hat + a (v - e_hat) - b i_hat + (phi / Ts) c J i_prev, which is
   i_hat + (T / Ld) (v - R i_hat + w_obs (Ld - Lq) J i_prev - e_hat).
5. Correction, with the innovation d = i[k] - i_pred: i_hat = i_pred + G1 d and
   e_hat = Rot(phi) e_hat - G2 d.
6. Rot(phi) (x, y) = (x C - y S, x S + y C), with S = phi (1 - phi^2/6 (1 - phi^2/20 (1 - phi^2/42)))
   and C = 1 - phi^2/2 (1 - phi^2/12 (1 - phi^2/30)), which are within 2^-16 of sin phi and cos phi for
   \|phi\| up to 0.7 rad. phi is not limited. Beyond 0.7 rad the series loses accuracy.
7. i_prev = i[k].
8. The segment ends with an observer entry: ``obs.valid`` with the axis, the entry's EMF
   e_out = e_hat - (phi / 2) J e_hat and the age ``job.age`` plus the cycles from issue to
   ``obs.valid``.

A job with ``job.restart`` starts the observer afresh: i_hat and i_prev take i[k], e_hat is zero and
no prediction is made, and the job still sends its entry. A job with ``job.reseed`` and without
``job.restart`` keeps i_hat and i_prev, but first replaces e_hat by its magnitude along the angle in
use turned a quarter turn by the sign of w_obs, \|e_hat\| sgn(w_obs) (-sin_park, cos_park) with
sgn(0) = +1, because the states are more than one interval old. A job without ``job.observe`` neither
reads nor writes the observer states and sends no entry. A hold job runs the observer like any job.
A core reset clears the states of every axis.

The prediction holds the EMF constant over an interval, so e_hat converges on the mean EMF of the
interval, which is the EMF half an interval later than its start. After step 5, e_hat is thus the
EMF of the interval that follows sample k, and it leads the EMF at the window centre by phi / 2. The
entry turns it back by phi / 2 to first order, so that its stamp, the window centre, holds. The angle
of e_out is within (phi / 2)^3 / 3 rad of the exact back turn (0.06 degree at phi = 0.3 rad).

The voltage v covers exactly the interval between the two samples' window centres, and compares
load at vertices, so no interval straddles a load. The observer's instructions fill idle issue slots,
and the job timing and accuracy are given in the Control datapath section (Observer segment).

Modulator
---------

Besides the on-time counts between sample events, which the hysteresis-reference program reads,
each phase counts the cycles in which its switching state is high and the phase is started, over
every interval between two consecutive carrier points of the sample mode, from a carrier point's
cycle up to the cycle before the next. These carrier points are the window centres of the samples,
in synchronous and in asynchronous mode. The counts hold only voltage that reached the gates. After
a park exit, a trip release, a re-arm or an enable, the intervals before the first whole pulses
count zero, although the compares in use from before the outage still drive the switching states.
``sw.ontime_obs[n][k]`` changes at the end of each ``sample_event`` cycle to the counts of the interval
that ends at that event's carrier point, and then holds until the next sample event, so the counts
stay right for any event delay. A carrier point that gives no event gives no new counts. Counts
saturate at 65535.

The gate enable of an axis falls when ``angle.valid[n]`` falls, as at a loss of lock: the gates go
all-off from the next cycle and stay all-off until the first compares computed since then have
loaded. An axis waiting for its angle, whether on a resolver or sensorless, therefore never switches
on stale compares.

Scheduler
---------

The sample registers of an axis take ``sw.ontime_obs[n]`` with every delivery, together with the
samples. At issue of a control job:

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - ``observe``
     - ``cfg.sensorless[n]`` in the pick cycle, when the job has fresh samples
   * - ``reseed``
     - the axis had a skipped event (for any reason, the angle-valid gate included) or a refilled
       event since its last issued control job, or the job observes after a lost sample of an
       asynchronous slot (see below)
   * - ``omega_obs``
     - ``angle.omega_obs[n]`` in the pick cycle
   * - ``age``
     - cycles from the window centre of the samples (the cycle of their sample event less the event
       delay, bits [15:0] of CFG word CFG_PWM_FIRST + 1) to the issue cycle, saturating at 65535
   * - ``ontime_obs``
     - the counts latched with the samples

The observer takes one step per sample. The samples of a job are fresh when the bank has delivered
samples of the axis since the pick cycle of the last control job of the axis with ``job.observe``
set (since the core reset when there was none), a delivery in a pick cycle counting for the next
job. A control job of a sensorless axis without fresh samples runs its law without the observer: it
neither reads nor writes the observer states and sends no entry to the resolver unit. Every sample
is therefore observed at most once.

In synchronous mode a slot takes the first delivery after its trigger, so every control job has
fresh samples. In asynchronous mode the samples are still taken at the carrier points of the sample
mode, and the loop timer sets only when jobs run. A slot triggered in asynchronous mode uses the
latest samples delivered by the bank (see Job slots), which an earlier job may already have
observed. The observer on-times are counted between carrier points in every mode, so they cover the
interval between the window centres of the samples of two observing jobs when no delivery lies
between them.

A sample is lost to the observer when it is delivered after the last observing job and replaced by a
later delivery before the next one. An observing job of a slot triggered in asynchronous mode sets
``job.reseed`` when a sample was lost since the last observing job of its axis (a timer period longer
than the sample interval, or a delivery while a job waited), as a skipped event does, because its
on-times cover only the last interval while its states are older. A control job with
``job.restart`` on a sensorless axis that has no fresh samples counts as a lost sample too: its
restart does not reach the observer states, so the next observing job re-seeds them instead. A slot
triggered in synchronous mode sets ``job.reseed`` by skipped and refilled events alone. ``job.age``
is the age of the samples the job uses, whether or not it observes.

.. list-table:: observer steps of a sensorless axis in asynchronous mode, samples every N cycles
   :header-rows: 1

   * - PRM_TIMER
     - control jobs per sample
     - jobs with ``observe``
     - jobs with ``reseed``
   * - N / 2
     - 2
     - the first job after each delivery
     - none
   * - N
     - 1
     - every job
     - none
   * - 1.5 N
     - 2/3
     - every job
     - every job after two deliveries, so every second job

Tracking is specified for PRM_TIMER up to the sample interval N, which is 2P for SMP_ZERO and
SMP_PERIOD, P for SMP_BOTH and P/2 for SMP_QUAD. With a longer timer period the observer still runs
and re-seeds at every job that follows a lost sample, and its figures are not specified.

On a sensorless axis PRM_TS is the sample interval N in both modes, because the observer takes one
step per sample. The PI integrators step at every job, so under asynchronous sampling KI and KB are
set per timer period, KI x PRM_TIMER / N for a gain designed per sample interval.

In asynchronous mode the Park pair of a job is requested at its job event with the latest VERTEX,
while the slot takes the latest samples delivered before the issue. A sample event whose delivery
falls between the job event and the issue therefore gives the job samples one interval newer than its
Park pair. The window is the cycles from the job event to the issue, about 30 cycles before each
sample event, and the error is one sample interval of rotation (1.9 degrees at a back EMF of 0.3 per
unit with N = 2000). A loop timer whose events stay out of that window avoids it.

In asynchronous mode the jobs of the loop timer before the first settled delivery after an enable are
check skips. MISSED_LIMIT must therefore exceed the timer periods from the enable to the first
settled sample, or be written once the axis runs.

A rising ``angle.valid[n]`` raises a restart request (see Integrator flags), because the gates were
off while the angle was not valid.

An event that the scheduler skips because ``angle.valid[n]`` is low is a gate skip. It is counted in
SCHED_GATE_SKIPS (STATUS word 38, [15:0], saturating) and not in SCHED_SKIPPED, it neither adds to nor
clears the run of events without an issued job, and it gives no ``evt_skipped`` pulse. The
missed-deadline cause therefore does not trip an axis that waits for its angle, and a loss raises one
cause, not two. This applies to resolver-source axes too.

Observer slots
--------------

``sid_rdc`` tracks the back EMF of each sensorless axis as it tracks a resolver. The datapath sends
an entry on ``obs`` for every control job with ``job.observe``, so one per sample, and observer slot
s serves axis s.
Slot s runs while ``res.obs_run[s]``, ``cfg.sensorless[s]`` and ``cfg.axis_enable[s]`` are high and
``parked`` is low, so it stops in the cycle in which its axis is disabled, leaves SENSORLESS or is
parked, one cycle before the angle unit lowers ``obs_run``. An entry of slot s is taken while the
slot runs and dropped otherwise. Every entry
is an update: it has no peak sign, no settled flag and no rail. Its sample is

  C = floor(e_alpha / 2^7), S = floor(e_beta / 2^7),

25-bit signed values in units of 2^-19 of a per-unit EMF (``e_alpha`` and ``e_beta`` carry 26
fraction bits, so the shift never saturates), and its stamp is the arrival cycle less ``obs.age``.
The CORDIC gives psi = atan2(S, C) and M, and the prediction, error, correction and first-update
initialization are those of a resolver with the slot's own words. The update leaves on
``res.update_valid`` with ``update_obs`` = 1 and ``update_res`` = s, with theta', omega' and the
age of the stamp (``obs.age`` plus the cycles from the entry to the update, saturating at 65535).
The entries of a slot must come with rising stamps, as the datapath sends them; an entry whose stamp
lies before the slot's last used stamp is taken with dt = 2^24 - 1.

An entry that arrives while an earlier entry of its slot waits in the queue takes that entry's
place: its sample and stamp replace the waiting ones and the earlier entry is not served. An entry
that arrives in the cycle in which the job of the earlier entry starts, or later, joins the queue
behind the others, so a slot can have one entry in progress and one waiting.

A slot checks MAG_LOW, MAG_HIGH, TRACK, SPEED and ACQ as a resolver does. RAIL, DC and CHANNEL do
not apply, whatever word 3 holds. A failing check restarts the acquisition (VALID is cleared and the
next update initializes the loop) and shows its bits in word 13 [15:8] of that update, but raises no
fault level, no ``evt_res_fault`` pulse and no RES_FAULT bit. ``res.obs_valid[s]`` is the slot's
VALID, set by the run of good updates as for a resolver; no ``evt_res_valid`` pulse belongs to it.

While slot s does not run it is held restarted: VALID is cleared from the next cycle, its
queued entry and its job in progress are dropped, an update due in that cycle is not given, UPDATES
is cleared, and the next entry initializes the loop. A single cycle in which it does not run
restarts the slot.

The words of a slot are described under Registers. A core reset restarts every slot (VALID 0, no
update) and drops the slots' waiting entries.

Sensorless source in the angle unit
-----------------------------------

A motor axis with AX_CTRL.SENSORLESS takes its angle from observer slot n of the resolver unit.
Each such axis has a mode machine that starts the motor on a forced angle, hands over to the
observer angle once the slot tracks at speed, and falls back or stops when the slot cannot be
trusted. RES_SOURCE, ANGLE_SRC, POLE_PAIRS and OFFSET are ignored on a sensorless axis, and its
encoder tracking continues.

.. list-table:: ``sid_angle``, ports added or extended
   :header-rows: 1

   * - port
     - modport
     - use
   * - ``cfg``
     - ``sid_cfg_if.angle``
     - also ``sensorless``, ``sl_cfg`` and ``rearm``; drives ``sl_status``, ``evt_sl_mode`` and
       ``evt_sl_lost``
   * - ``res``
     - ``sid_res_if.angle``
     - also ``update_obs`` and ``obs_valid``; drives ``obs_run``
   * - ``angle``
     - ``sid_angle_if.angle``
     - also drives ``omega_obs``
   * - ``pm``
     - ``sid_pm_if.unit``
     - ``parked``

All rules below count ``clk_i`` cycles. The mode is a register: a decision taken from the values
of cycle t shows from cycle t + 1. The axis is *active* in a cycle when SENSORLESS, ENABLE
(``cfg.axis_enable[n]``) and not ``pm.parked`` hold in it.

Modes
~~~~~

.. list-table::
   :header-rows: 1

   * - mode
     - angle in use, speed in use
     - ``angle.valid[n]``
     - ``res.obs_run[n]``
   * - SL_OFF (0)
     - 0, 0
     - 0
     - 0
   * - SL_FORCED (1)
     - theta_f, omega_f
     - 1
     - 1, except the first cycle after an entry with restart
   * - SL_OBSERVER (2)
     - theta_obs + OFFSET mod 2^32, w_obs
     - 1
     - 1
   * - SL_LOST (3)
     - 0, 0
     - 0
     - 0

In every cycle the first rule that applies gives the next mode:

#. The axis is not active: SL_OFF.
#. The mode is SL_OFF, or ``cfg.rearm[n]`` is 1: SL_FORCED with restart.
#. ``events.sample_event[n]`` in SL_FORCED, during the alignment or after it: SL_OBSERVER when
   SLOT_VALID is 1 and \|w_obs\| >= HANDOVER; otherwise SL_LOST with LOST_CAUSE 1 (time-out) when
   TIMEOUT is not 0 and the time-out count after this event is at least TIMEOUT; otherwise no
   change.
#. ``events.sample_event[n]`` in SL_OBSERVER: SL_FORCED when \|w_obs\| < LOW; otherwise SL_LOST
   with LOST_CAUSE 2 (loss) when SLOT_VALID is 0; otherwise no change.

The mode therefore changes only at sample events, except for the enable, the disable, park, the
re-arm and the core reset. A re-arm restarts the axis from any mode, SL_FORCED included. A slot
that already tracks a turning rotor can take over during the alignment, so a re-arm at speed needs
no alignment once the slot is valid again. Every speed comparison uses the magnitude of the speed,
and the limits are unsigned.

Forced angle
~~~~~~~~~~~~

The forced angle theta_f is a 40-bit angle in units of 2^-40 turn, and omega_f a signed speed in
2^-40 turn per cycle. In every cycle theta_f advances by omega_f, in every mode, unless one of the
loads below applies. SL_FORCED_ANGLE and the angle in use show theta_f / 2^8.

A restart (entry into SL_FORCED from SL_OFF or by a re-arm) sets theta_f = ALIGN_ANGLE x 2^24,
omega_f = 0 and OFFSET = 0, clears the alignment count, the time-out count and LOST_CAUSE, and
holds ``res.obs_run[n]`` low in the first cycle of SL_FORCED. ALIGN_ANGLE is read in the restart
cycle.

The first ALIGN_SAMPLES sample events in SL_FORCED after a restart that do not hand over hold the
alignment: each adds one to the alignment count and leaves omega_f at 0. The sample event at which
the count is at least ALIGN_SAMPLES ends the alignment, and so does a handover. ALIGN_SAMPLES is read
at each sample event, so lowering it during the alignment ends the alignment at the next event.
ALIGNING reads 1 in SL_FORCED from a restart up to the end of the alignment, also when ALIGN_SAMPLES
is 0.

A sample event in SL_FORCED that ends the alignment or comes after it, and does not hand over,
makes one ramp step of omega_f toward the target T = SL_TARGET (signed, read at the event):

   omega_f' = T if \|T - omega_f\| <= ACCEL, else omega_f + ACCEL if T > omega_f, else omega_f - ACCEL

The step is made also at the event of a time-out. TARGET and ACCEL can be written while the axis
runs.

Start time-out: at every sample event in SL_FORCED, the alignment and the handover event included,
the count C becomes min(C + f, 65535), with f = 1 when \|omega_f\| >= HANDOVER for the omega_f of
that cycle and f = 0 otherwise. The count is kept through SL_OBSERVER and a return to SL_FORCED. It
is cleared by a restart, in every cycle in which the axis is not active, and by a core reset.
SL_STATE[31:16] shows it.

Observer angle
~~~~~~~~~~~~~~

An update on ``res.update_valid`` with ``res.update_obs`` = 1 in cycle u is of slot
s = ``update_res[1:0]``. Axis s takes it when SENSORLESS[s] is 1 and ``res.obs_run[s]`` is 1 in
cycle u, and shows it from cycle u + 4 unless ``res.obs_run[s]`` is low in any of cycles u + 1 to
u + 3, which drops it. With angle theta', speed omega' and age a of the update, and
omega_s = omega' (-2^31 taken as -(2^31 - 1)), the 40-bit observer angle from cycle u + 4 until the
next update shown is

   A(t) = theta' x 2^8 + omega_s x (t - u + a) - 2^38 x sgn   (mod 2^40),   sgn = +1 for omega_s >= 0, -1 for omega_s < 0

and theta_obs = floor(A / 2^8), w_obs = omega_s. The quarter turn makes theta_obs the d-axis angle
of a back EMF that leads it in the direction of rotation. ``res.obs_run[s]`` low in cycle c is a
slot restart: from cycle c + 1 the axis holds no update, A = 0 and w_obs = 0, until the next update
taken is shown. ``angle.omega_obs[n]`` is w_obs while SENSORLESS[n] is 1 and 0 otherwise.

SLOT_VALID = ``res.obs_valid[n]`` and ``res.obs_run[n]`` and the axis shows an update taken since
its last slot restart. The last two terms keep a VALID left over from before a restart, or a VALID
that rises before its update has landed, from handing over on a stale observer angle.

Handover and return
~~~~~~~~~~~~~~~~~~~

At the handover in cycle t the offset is set to OFFSET = theta_f - theta_obs (mod 2^32, read as a
signed number), both of cycle t, so the angle in use moves on from theta_f without a jump. At every
later sample event that keeps the mode in SL_OBSERVER, OFFSET moves toward 0 by at most STEP:
OFFSET' = max(OFFSET - STEP, 0) for OFFSET >= 0 and min(OFFSET + STEP, 0) for OFFSET < 0. A return
to SL_FORCED, an entry into SL_LOST and a restart clear OFFSET; otherwise it holds (also in SL_OFF
entered from SL_OBSERVER).

On a return to SL_FORCED in cycle t the forced angle continues from the angle in use:
theta_f(t + 1) = A(t) + OFFSET(t) x 2^8 + w_obs(t) (mod 2^40) and omega_f(t + 1) = w_obs(t). A
return repeats no alignment and keeps the time-out count and the running slot, so the axis hands
over again at the next sample event with SLOT_VALID and \|w_obs\| >= HANDOVER. An entry into
SL_LOST or SL_OFF loads neither theta_f nor omega_f: theta_f goes on advancing by omega_f until the
next restart, although neither is in use.

Outputs
~~~~~~~

``angle.valid[n]`` of a sensorless axis is 1 in SL_FORCED and SL_OBSERVER, and ``angle.omega[n]``
is the speed in use. Angle and speed in use are 0 in SL_OFF and SL_LOST. The vertex and output
angles are formed from the angle and speed in use with L = 0, as for a resolver source. ENC_THETA, ENC_OMEGA and ENC_FLAGS.READY show the angle in use, the
speed in use and ``angle.valid[n]``; the other ENC status fields keep their encoder meaning.

``fault.encoder[n]`` of a sensorless axis is 1 in the first cycle of SL_LOST only, once per entry,
and no encoder or resolver flag reaches it. ``cfg.evt_sl_lost[n]`` pulses in the same cycle.
Protection latches CAUSE_ENCODER from the pulse with its enable and scope, so one loss or start
time-out raises exactly one cause, and a re-arm clears it and restarts the axis. In SL_LOST the
scheduler issues no job and the gates are all-off, whether or not the cause is enabled.
``cfg.evt_sl_mode[n]`` pulses in the first cycle of every new mode. A re-arm in SL_FORCED changes
no mode and gives no pulse, and the change to SL_OFF made by a core reset gives none either.

The angle accuracy of a sensorless axis applies in steady operation in SL_OBSERVER, after the
handover offset has been stepped to zero and the current loop has settled. No settling time is
specified after an enable, a re-arm, a park exit or a core reset. During the handover and the offset
step, the angle in use differs from the observer angle by at most SL_OFFSET.

Reset
~~~~~

A core reset sets every mode to SL_OFF and clears theta_f, omega_f, OFFSET, the counts, LOST_CAUSE,
the slot angles and speeds and every update in flight. The mode is SL_OFF in the first cycle after
the reset, and an active axis shows SL_FORCED, after a restart, from the second, with its
``evt_sl_mode`` pulse in that cycle. ``angle.valid`` is therefore low from the first clock edge of
the reset to the end of the first cycle after it. A host reset clears SENSORLESS and the enables,
so every axis goes to SL_OFF in the cycle after.

Gains
-----

Leaving the saliency term and the turn aside, the errors of i_hat and e_hat follow the matrix
[[(1 - G1)(1 - b), -(1 - G1) a], [G2 (1 - b), 1 - G2 a]] with a = Ts / Ld and b = R Ts / Ld. A double
error pole at z (0 < z < 1) is placed by G1 = 1 - z^2 / (1 - b) and G2 = (1 - z)^2 / a. The tracking
loop of an observer slot updates once per sample interval of N cycles, and a double pole at z_t is
placed by KP = 1 - z_t^2 and KI = (1 - z_t)^2 x 2^8 / N, each written as MANT / 2^(16 + SHIFT).

MAG_MIN of an observer slot should lie above the EMF that the observer reports for a rotor that
barely turns, so that the slot restarts instead of tracking it, and LOW above the speed at which the
EMF reaches MAG_MIN. After a fresh start the convergence of e_hat turns its angle faster than a slow
rotor does, so a slot that starts on a turning rotor can briefly track a speed of the wrong sign.
VALID_COUNT must cover that transient before a handover is allowed.

The observer's voltage is counted from the switching states ahead of the dead-time stage, while the
phase voltage in a dead time follows the sign of the phase current. The EMF estimate therefore
differs from the machine's EMF by the dead-time voltage, about (4 / pi) D / N of the DC link along
the current, with D the dead time and N the cycles of the sample interval (0.0027 per unit at D = 4
and N = 2000), whatever AMOUNT is. A braking current lowers the estimated magnitude by this amount
and a driving current raises it. MAG_MIN should lie that far above the lowest EMF at which the slot
must stay valid, and LOW above the speed of that EMF.

Power
-----

``en_res`` is also high while any axis is sensorless and enabled and the block is not parked. In park
a sensorless axis stops like every motor axis, so the park target is unchanged, and after park it
restarts in FORCED with a restarted slot.

Registers
---------

The sensorless block of axis n holds sixteen words at axis offset 0x040 + 4 w, configuration words 0
to 7 and status words 8 to 15. The configuration words are RW, reset by the host to 0, and can be
written at any time. The angle unit takes them at the next sample event.

.. list-table:: sensorless configuration words
   :header-rows: 1

   * - word
     - name
     - fields
   * - 0
     - SL_ALIGN
     - [15:0] ALIGN_ANGLE, 2^-16 turn; [31:16] ALIGN_SAMPLES
   * - 1
     - SL_TARGET
     - [31:0] TARGET, forced target speed, signed, 2^-40 turn per cycle
   * - 2
     - SL_ACCEL
     - [31:0] ACCEL, unsigned, change of omega_f per sample event
   * - 3
     - SL_HANDOVER
     - [31:0] HANDOVER, unsigned handover speed
   * - 4
     - SL_LOW
     - [31:0] LOW, unsigned low speed
   * - 5
     - SL_STEP
     - [31:0] STEP, unsigned offset step per sample event, 2^-32 turn
   * - 6
     - SL_TIMEOUT
     - [15:0] TIMEOUT, start time-out in sample events, 0 disables
   * - 7
     - \-
     - reserved, reads zero, writes complete and are ignored

A write to SL_HANDOVER or SL_LOW is refused with PSLVERR, and changes nothing, when the word it would
leave (its strobed bytes written, the others kept) and the other word give a nonzero HANDOVER with
LOW >= HANDOVER, compared as unsigned numbers.

.. list-table:: sensorless status words (RO, core)
   :header-rows: 1

   * - word
     - name
     - fields
   * - 8
     - SL_STATE
     - [1:0] MODE (0 OFF, 1 FORCED, 2 OBSERVER, 3 LOST), [2] ALIGNING, [3] SLOT_VALID, [5:4]
       LOST_CAUSE of the last entry into LOST (1 start time-out, 2 loss, 0 after a restart),
       [31:16] start time-out count
   * - 9
     - SL_FORCED_ANGLE
     - theta_f
   * - 10
     - SL_FORCED_SPEED
     - omega_f, signed
   * - 11
     - SL_OBS_ANGLE
     - theta_obs, 0 while SENSORLESS is 0
   * - 12
     - SL_OBS_SPEED
     - w_obs, signed, 0 while SENSORLESS is 0
   * - 13
     - SL_OFFSET
     - the handover offset, signed
   * - 14
     - SL_ANGLE
     - the angle in use
   * - 15
     - SL_SPEED
     - the speed in use, signed

A write to AX_CTRL of axis n is refused with PSLVERR, and changes nothing, when in its setup cycle:

* ENABLE is 1 (the register, not the written value) and the write changes SENSORLESS;
* the resulting SENSORLESS is 1 and the resulting RES_SOURCE or LEND is 1.

These rules apply to every AX_CTRL write, beside the lending rules. A write with PSTRB byte 2 low
leaves bits [23:16] unchanged and is checked with their old values. PRM_MODE.async_enable does not
enter these rules, and a commit to a sensorless axis is taken whatever its shadow set holds, because
the scheduler keeps one observer step per sample in both modes (see Scheduler).

Observer slot s (0 to 3) has a block of sixteen words at 0xA00 + 0x40 s. Words 0 to 6 are RW with
the fields of the resolver block (RES_DC is unused), reset 0 by the host; word 7 is reserved. Words
8 to 14 are RO core and read as the resolver status words, with these differences.

.. list-table:: observer slot status
   :header-rows: 1

   * - word
     - name
     - fields
   * - 13
     - OBS_FLAGS
     - [0] ON (the slot runs), [1] VALID, [2] SETTLED (1 after the first update), [3]
       ACQUIRING, [4] FAULT (reads 0), [15:8] the fault bits of the last update (bits 2, 3 and 7
       read 0), [31:16] UPDATES since the last restart, saturating
   * - 14
     - OBS_EMF
     - [15:0] e_alpha, [31:16] e_beta of the entry of the last update, each floor(e / 2^11)
       saturated to -32768..32767 (Q1.15)
   * - 15
     - \-
     - reads zero

Words 8 to 14 show an update from the cycle after its ``res.update_valid`` and read zero after a
core reset until the first update, except the live bits ON, VALID and ACQUIRING. A restart of a slot
that stops keeps words 8 to 12 and 14. Offsets 0xB00 to 0xFFF are unmapped.

PRM words 28 (OBS_G1) and 29 (OBS_G2) are coefficient words (mask 0x3F03FFFF) in both parameter
sets, so the gains are applied atomically with R, Ld and Lq. COEF words 16 (OBS_SALIENCY) and 17
(OBS_WTS) are read at axis offsets 0x0C0 and 0x0C4 like every COEF word.

Resets
------

A core reset clears the observer states of every axis, every observer slot, the mode machine and the
sensorless status words. It also clears ENABLE, so every mode is OFF until software enables the
axis again, which then enters FORCED with alignment. SENSORLESS, the sensorless words, the slot words, G1 and G2 are host registers
and are kept. A host reset returns them to their reset values and disables every axis, so every mode
goes to OFF. Because a core reset clears ENABLE, SENSORLESS can be changed by the first write after
it. An access in the first cycle after either reset follows the host section. In particular, an
SL_HANDOVER, SL_LOW or AX_CTRL write taken after a host reset is checked against the reset values,
and a *core* word set up in the last core reset cycle answers PSLVERR.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - an observer entry and a waiting entry of the same slot
     - the new entry takes the waiting entry's place, sample and stamp; the waiting entry is not served
   * - an observer entry and the start of the job of the waiting entry of its slot
     - the waiting entry is served; the new entry joins the queue behind the others
   * - slot s stops (``obs_run``, SENSORLESS or ENABLE of axis s low, or ``parked`` high) while an entry
       of it is queued, in progress or in its update cycle
     - the entry is dropped and no update is given
   * - a re-arm and a sample event of a sensorless axis in one cycle
     - the re-arm wins: the axis enters FORCED with alignment

Assertions
----------

The bound checker ``sid_host_checker`` also states that SENSORLESS never changes while the axis was
enabled, is never set with RES_SOURCE or LEND, and that a nonzero SL_HANDOVER is always above
SL_LOW. The bound checker ``sid_sched_checker`` states that a control job observes exactly when its
axis was sensorless in the pick cycle and has fresh samples, that a slot triggered in synchronous
mode observes whenever its axis is sensorless and re-seeds only after skipped and refilled events,
and that an observing job of an asynchronous slot after a lost sample carries ``job.reseed``.
