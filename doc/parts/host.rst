Host interface and register map
===============================

The host interface is an APB4 slave with a 14-bit byte address and 32-bit data. It holds the
register file: global control, and per axis the control register, the command register, the current
references, interrupt state, the direct configuration words, and the shadow and active parameter sets.
Live status comes from the units and is read through the same map.

APB transfers
-------------

Register accesses complete with no wait state: PREADY is high in the first access-phase cycle. Read data
is captured in the setup cycle (PSEL high, PENABLE low), so a read returns the register value of that
cycle, also in back-to-back transfers where PSEL stays high. A write takes effect at the clock edge that ends the access phase. PPROT is accepted
and ignored. PSTRB selects the bytes written to a read-write register; bytes whose strobe is low keep
their value, and a write with PSTRB zero changes nothing but completes normally. For write-one-to-clear
and command registers only the strobed bytes act.

A transfer answers PSLVERR in these cases, and then a write changes nothing and a read returns zero:

* the address is not mapped, or PADDR[1:0] is not zero;
* a write to a read-only register or block;
* a write to a shadow parameter word of an axis whose commit is pending;
* an access that needs the core (marked *core* below) while ``rst_ni`` is asserted in the access-phase
  cycle.

Reserved bits of every register read as zero and ignore writes.

Resets
------

``presetn_i`` resets the host alone: every register below returns to its reset value, every pending
commit is dropped and the interrupt state is cleared. The axis enables go low, so every axis goes to
all-off through the normal path. While ``presetn_i`` is asserted PREADY is held low, so a transfer that
is in its access phase then completes only after the reset has ended, against the reset values.

``rst_ni`` resets the core. While it is asserted, accesses marked *core* answer PSLVERR and all other
accesses complete normally. A core reset also clears every ``AX_CTRL.ENABLE`` bit and every pending
commit, so an axis drives no gate after a core reset until software enables it, commits a parameter set
and re-arms it (protection leaves core reset with a reset cause latched on every axis). Other host
registers keep their values across a core reset. Because protection leaves a core reset with its reset
cause latched on every axis, AX_IRQ_STATUS.TRIP of every axis reads 1 after a core reset.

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
     - [0] CAP_TRIGGERED, [1] PARKED
   * - 0x018
     - GLB_IRQ_ENABLE
     - RW
     - 0
     - same bits as GLB_IRQ_STATUS
   * - 0x020
     - CAP_CTRL
     - RW
     - 0
     - capture control, see the capture buffer
   * - 0x024
     - CAP_STATUS
     - RO, core
     - \-
     - capture status, see the capture buffer
   * - 0x040 + 4i
     - PM_COUNT[i], i = 0..7
     - RO, core
     - \-
     - power manager counters: 0 total cycles, 1 datapath, 2 CORDIC, 3..6 axis 0..3, 7 capture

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
       [9] ANGLE_SRC (0 encoder, 1 Hall); [10] CAPTURE, records of this axis go to the capture buffer.
       ENABLE is also cleared by a core reset.
   * - 0x004
     - AX_CMD
     - RW, core
     - 0
     - [0] COMMIT: writing 1 requests the shadow set to be applied; reads 1 while the commit is pending.
       [1] REARM: writing 1 re-arms protection (one-cycle pulse); reads 0.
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
     - [0] TRIP, [1] OVERRUN, [2] LOCK_LOST, [3] INDEX, [4] APPLIED, [5] SKIPPED
   * - 0x010
     - AX_IRQ_ENABLE
     - RW
     - 0
     - same bits as AX_IRQ_STATUS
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
       scheduler, 40 to 47 modulator, 48 to 55 datapath, 56 to 63 read zero

Offsets 0x014 to 0x0FF of an axis are unmapped. The capture window at 0x2000 to 0x2FFF is unmapped
until the capture buffer is part of the block, and every address from 0x3000 up is unmapped.

Parameter sets and commit
-------------------------

Software writes the shadow words of an axis and then writes AX_CMD.COMMIT. The commit stays pending
until the scheduler applies it, normally together with the axis's next job issue (see the scheduler).
In the cycle after the scheduler's apply, every active word takes the shadow value and COMMIT clears.
The active set therefore changes atomically, and a shadow write while the commit is pending is refused
with PSLVERR, so the copied set is exactly the one committed. A commit write while a commit is already
pending changes nothing. A commit write that completes in the same cycle as the copy leaves a new
commit pending, of the same shadow set.

The scheduler's apply sets AX_IRQ_STATUS.APPLIED.

Interrupts
----------

Each axis has an interrupt line ``irq_o[n]``, high while any bit of AX_IRQ_STATUS is set with its
enable bit; ``irq_o[4]`` does the same for GLB_IRQ_STATUS and GLB_IRQ_ENABLE. A status bit is set by
its event and cleared by writing 1 to it. When an event and a clearing write meet in one cycle, the
bit stays set. The lines are registered (one cycle after the status bit).

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - shadow write and the apply of its axis's commit
     - the write answers PSLVERR while the commit is pending, including the cycle of the copy
   * - commit write and the copy of an earlier commit
     - the copy happens and the new commit stays pending
   * - interrupt event and write-one-to-clear of the same bit
     - the bit stays set
   * - re-arm and a new trip
     - see protection
   * - core reset and a commit or enable write
     - the core reset wins: the enable and the commit are cleared
