Control datapath
================

The control datapath (``sid_dp``) runs the current-control arithmetic of all four axes, one job at a
time. A microcode sequencer steps the program selected by the job through a pipeline of two 18x18 signed
multipliers and a two-stage adder-limiter. Operands come from a scratch file that a job owns while it
runs, from the per-axis state file, from the job's inputs, from the active parameter set of the axis and
from a constant table. The programs are fixed in a ROM and statically scheduled, so the datapath has no
interlocks and every job of a program takes the same number of cycles. The unit runs on the gated
datapath clock and is reset by ``rst_ni``.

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
     - active parameter sets (PRM words 3 to 31), CFG words 48 to 55; drives STATUS words 48 to 55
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
     - measured on-times, not used by the PI program
   * - ``rec``
     - ``sid_record_if.dp``
     - one 128-bit record per control job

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
current, voltage or integrator is rounded to 18 bits inside a product. B is one of a PRM coefficient,
a constant, a sine or cosine split into an upper 18-bit and a lower 14-bit part (two instructions
together are exact), a Newton-Raphson seed, or a 32-bit value normalized to an 18-bit mantissa with an
exponent (relative error at most 2^-18). Internal values are signed 32-bit with 26 fraction bits, so
they lie in [-32, 32) per unit with a resolution of 2^-26. Every result saturates to that range.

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
     - preparation
   * - ``job.busy`` high
     - cycles 1 to 92
     - cycles 1 to 4
   * - first read of the active parameter set
     - cycle 2
     - \-
   * - ``vref.valid[axis]`` (not when ``job.hold`` is set)
     - cycle 84
     - \-
   * - ``job.done``, ``rec.valid`` and STATUS update
     - cycle 92
     - cycle 4 (no record, no STATUS update)

``done`` pulses in the last cycle in which ``busy`` is high, so the next job can issue in the cycle
after ``done``. An issue while ``busy`` is high is ignored. ``pm.dp_busy`` equals ``job.busy``. The active parameter set is read only from cycle 2
on, so a set applied together with the job is the one used. The integrator and last-voltage state of
the axis is written at the latest at the end of the ``done`` cycle, before the next job can read it.

A control job (``job.kind`` is ``JOB_CONTROL``) runs the program of ``job.law``. A preparation job
(``JOB_PREPARE``) runs the preparation program, which for the PI law does no arithmetic and completes
with ``done`` after four cycles. The deadbeat and hysteresis-reference programs have reserved places
in the ROM (256 words: PI from word 0, deadbeat from 96, hysteresis reference from 192, preparation
from 224) and are not yet built. A control job with ``job.law`` other than ``LAW_PI`` currently
completes like a preparation job: it writes no voltage reference, record or STATUS word.

Number formats and parameters
-----------------------------

A coefficient word (``sid_coef_t``) has the value mant x 2^(exp-17), with mant the signed 18-bit field
[17:0] and exp the signed 6-bit field [29:24]. A Q1.15 field has the value of its signed 16 bits divided
by 2^15.

.. list-table:: PRM words of the datapath (active set of each axis)
   :header-rows: 1

   * - word
     - name
     - field
     - meaning
   * - 3
     - ``PRM_VLIMIT``
     - [15:0] Q1.15
     - radius L of the voltage circle, fraction of the DC-link voltage, 0 < L < 1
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
     - stator resistance, per unit (deadbeat)
   * - 18
     - ``PRM_LD``
     - coefficient
     - d inductance Ld, per unit (feedforward and deadbeat)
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
     - sample interval, per unit (deadbeat)
   * - 22
     - ``PRM_WSCALE``
     - coefficient
     - W, per-unit electrical speed per turn per cycle
   * - 23
     - ``PRM_VDC_MIN``
     - [15:0] Q1.15
     - lower guard Vmin of the DC-link voltage, per unit, 1/8 <= Vmin < 1
   * - 24 to 31
     - \-
     - \-
     - reserved for coefficients derived by the preparation program

Bits outside the listed fields are ignored. ``PRM_MODE.ff_enable`` switches the cross-coupling
feedforward on. The gains must make the DC-link reading (channel 3) positive in normal operation.

CFG words 48 to 55 have no fields and no effect.

PI law
------

The PI program computes the following values of axis n, in this order, from the job's samples s_c
(``job.sample[c]``, integers), sines and cosines (``job.sin_park`` and the others divided by 2^30), speed
(``job.omega`` divided by 2^40, turns per cycle) and references (``job.id_ref``, ``job.iq_ref`` as
Q1.15). The state of the axis consists of the integrators I_d, I_q and the last applied voltage U_d,
U_q, in per unit. A job with ``job.init`` or ``job.hold`` set is a preload job.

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
14. Last voltage: U_d = v'_d, U_q = v'_q, except in a hold job, which leaves U unchanged.

The integrators and voltages are values in per unit; the limit and the outputs are fractions of the
DC-link voltage. The preload makes the first output of an init job equal the last applied voltage
(as limited by the circle at the present DC-link voltage), and a hold job reproduces the preload at
every sample without moving the integrators. Reset sets I and U of every axis to zero, so the first
init job after reset starts from zero volts.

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

Outputs
-------

Outputs round to Q1.15 by round half up (floor(x 2^15 + 1/2)) and saturate to [-32768, 32767].
``vref.v_alpha[n]`` and ``vref.v_beta[n]`` carry v_alpha and v_beta of step 12, and
``vref.law[n]`` takes ``job.law`` with them. ``vref.valid[n]`` pulses once per PI job, except a hold
job, which leaves all three unchanged. ``vref.i_alpha_ref`` and ``vref.i_beta_ref`` belong to the hysteresis-reference program and stay
zero.

The reported currents are i_d and i_q. The reported voltages vd and vq are m'_d and m'_q, the limited
voltage as a fraction of the guarded DC-link voltage V (after normalization and after the limit).

.. list-table:: STATUS words of axis n, updated at ``done`` of each PI job
   :header-rows: 1

   * - word
     - content
   * - 48
     - i_d, Q1.15 sign-extended to 32 bits
   * - 49
     - i_q, Q1.15 sign-extended
   * - 50
     - vd (m'_d), Q1.15 sign-extended
   * - 51
     - vq (m'_q), Q1.15 sign-extended
   * - 52
     - [15:0] v_alpha, [31:16] v_beta, Q1.15
   * - 53
     - V, the guarded DC-link voltage, 32 bits with 26 fraction bits
   * - 54
     - flags: [0] limit active (k < 1), [1] DC-link guard active (Vdc < Vmin), [2] init, [3] hold,
       [5:4] law
   * - 55
     - number of completed PI jobs of the axis, wrapping at 2^32

Record
------

``rec.valid`` pulses for one cycle with ``job.done`` of every control job that runs the PI program,
whatever the axis. The datapath does not see the capture selection of ``AX_CTRL``, so the capture
buffer keeps the records of the selected axes and drops the others.

.. list-table:: Record fields
   :header-rows: 1

   * - bits
     - content
   * - [15:0]
     - i_d, Q1.15
   * - [31:16]
     - i_q, Q1.15
   * - [47:32]
     - vd (m'_d), Q1.15
   * - [63:48]
     - vq (m'_q), Q1.15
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
   * - [111:104]
     - zero
   * - [127:112]
     - number of completed PI jobs of the axis, low 16 bits, including this one

Reset
-----

A core reset stops a running program without ``done``, clears ``busy``, the scratch file, the state of
every axis (I and U), the STATUS words, the record and the voltage references. Because the scheduler is
reset with the datapath, no job is lost that was still expected to complete. The datapath accepts an
issue in the first cycle after reset.

A host reset alone does not reach the datapath. A job that runs across it completes normally, with the
parameter words that it reads after the host has returned them to their reset values.
