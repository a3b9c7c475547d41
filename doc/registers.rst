The register file ``dm_regs`` is the AXI4-Lite slave of the block. It holds
every firmware-visible register, the shadow, pending and active sets of the
channel and global modes, the interrupt status, and the window onto the code
memory. It drives the configuration buses and the command pulses of the
units and collects their status. The space is 128 KB, addressed by the 17-bit
byte address of ``s_axil_awaddr`` and ``s_axil_araddr``. Every register is
one 32-bit word at a word-aligned offset, and address bits [1:0] and the
protection bits are ignored.

Address map
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Byte address
     - Block
   * - 0x00000 to 0x0FFFF
     - code memory window, word *i* at 4 *i*, words 0 to 13,823
   * - 0x10000 to 0x1003F
     - global registers
   * - 0x10040 to 0x1007F
     - front-end registers
   * - 0x10100 to 0x1017F
     - interference mitigation registers (``ifm.rst``)
   * - 0x10200 to 0x10253
     - measurement, PPS and time-mark registers
   * - 0x10400 to 0x10423
     - acquisition registers
   * - 0x10600 to 0x106FF
     - DMA rings, ring *r* at 0x10600 + 0x40 *r*
   * - 0x11000 to 0x11FFF
     - channel pages, channel *c* at 0x11000 + 0x80 *c*

Every address that no table below lists is unmapped, except the two kinds
named at the end of this paragraph. Unmapped addresses include code memory
words 13,824 to 16,383 (0x0D800 to 0x0FFFC), the offsets 0x78 to 0x7C of
every channel page, present or absent, the offsets 0x30 to 0x3C of every
ring and the gaps between the blocks. The pages of channels 8 x ``ENGINES``
to 31 exist in a smaller build only as address space. They read as zero,
ignore writes, and a command to them has no effect. A CH_CMD write to them
is answered as on a present page. The addresses of the interference
mitigation block (0x10100 to 0x1017F) that its table does not list also read
as zero and ignore writes, with OKAY.

Access rules
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Access
     - Read
     - Write
   * - RW
     - the value last written, reserved bits 0
     - stores the defined fields, reserved bits are ignored
   * - RW shadow
     - the shadow value last written
     - stores the shadow, which takes effect only through an apply
   * - RO
     - the current value
     - ignored, answered OKAY
   * - WO
     - 0
     - acts on the bits written as 1, stores nothing
   * - W1C
     - the status bit, which an event pulse in cycle *t* sets from cycle
       *t* + 1
     - a 1 clears the bit and a 0 leaves it, and a hardware set in the same
       cycle as the clear leaves the bit set

A register may mix fields of several access types, and its field table gives
the type of each field. Responses follow these rules:

* A read or write of an unmapped address returns SLVERR. A read returns
  data 0 with it, and a write changes nothing.
* A write whose ``s_axil_wstrb`` is not 4'b1111 is ignored and answered
  SLVERR at every address, those that read as zero included, because no
  register and no code-memory word takes a partial write.
* A write to a command register (CH_CMD, MEAS_CTRL, ACQ_CMD) with more than
  one command bit set is ignored and answered SLVERR. A write with no command
  bit set does nothing and is answered OKAY.
* Every other access is answered OKAY.

Transfers and timing
~~~~~~~~~~~~~~~~~~~~

The slave serves one read and one write at a time, and the two run
independently. The address and the data of a write may be accepted in either
order or in the same cycle. ``s_axil_awready`` falls in the cycle after the
address handshake and ``s_axil_wready`` in the cycle after the data
handshake. The cycle in which the later of the two handshakes completes is
the write's handshake cycle, and the sample index of the write is the value
of ``sample_index`` in that cycle, on the sample bus of ``dm_ifm`` (the bus
timeline of ``interface.rst``). Both ready signals rise again in the cycle
after the write response handshake. ``s_axil_arready`` is low from the cycle
after the read address handshake through the cycle of the read data
handshake.

.. list-table::
   :header-rows: 1

   * - Access
     - Response
   * - register write
     - ``s_axil_bvalid`` 2 cycles after the handshake cycle
   * - register read
     - ``s_axil_rvalid`` 3 cycles after the address handshake
   * - code memory write
     - ``s_axil_bvalid`` in the cycle after ``dm_codemem`` accepts the write,
       at least 4 cycles after the handshake cycle
   * - code memory read
     - ``s_axil_rvalid`` in the cycle after ``cm_rvalid``, at least 7 cycles
       after the address handshake
   * - ACQ_CMD write
     - ``s_axil_bvalid`` 2 cycles after the handshake cycle, one cycle later
       for each cycle that the write waits
   * - unmapped address
     - as a register access
   * - code memory words 13,824 and up
     - a write as a register write, a read ``s_axil_rvalid`` 2 cycles after
       the address handshake
   * - code memory write with a partial strobe
     - as a register write

A register write is performed at the end of the cycle after its handshake
cycle, so its register values, configuration outputs and command pulses are
seen from the second cycle after the handshake cycle. A register read samples the registers in the cycle after its address
handshake. A read therefore returns every write whose handshake cycle came
before the read's address handshake. A read and a write of the same register
accepted in the same cycle, the read returns the value before the write, and
a write accepted in a later cycle is not seen. The same order holds in the code
memory window, where a read and a write accepted in the same cycle are passed
to ``dm_codemem`` read first, and requests accepted in different cycles are
passed in the order of their acceptance.

A write to ACQ_CMD can wait before it is performed. ``dm_acq`` raises
``acq_cmd_hold`` while a further command could overflow its queue of refused
records, and no command pulse may follow a cycle in which ``acq_cmd_hold`` is
high. A write to ACQ_CMD, whatever its data and strobes, is therefore
performed at the end of the first cycle after its handshake cycle in which
``acq_cmd_hold`` is low, and its response follows in the next cycle. While
the write waits, ``s_axil_awready`` and ``s_axil_wready`` stay low as for any
write in progress, no command pulse is given and reads are served as usual. A
write that has waited takes as its sample index the value of ``sample_index``
in the cycle in which it is performed.

Reset
~~~~~

While ``rst_n`` is low, every register takes the reset value in the tables
below, and ``s_axil_awready``, ``s_axil_wready``, ``s_axil_arready``,
``s_axil_bvalid``, ``s_axil_rvalid``, ``cm_valid`` and ``irq`` are low. The
ready signals are still low in the first cycle in which ``rst_n`` is high
and rise in the next cycle. A request presented in the first cycle after
reset is therefore accepted in the second cycle and answered as any other,
and a read returns the reset value. The code memory contents are not reset.

Shadow sets
~~~~~~~~~~~

Modes that must change at a defined point of the signal go through a shadow
set. Firmware writes the shadow copy, which has no effect by itself, and an
apply command copies the whole shadow set into a pending set. The pending
set becomes active at the point given below. A second apply before the first
has taken effect replaces the pending set.

**Channel set.** The shadow set of a channel is CH_MODE, CH_SPACING, CH_BJ and
the ten loop words CH_LOOP_CTRL to CH_OVR_CARR_RATE.

* CH_CMD.APPLY copies the shadow set into the pending set and sends a MODE
  command to the channel's engine, carrying the replicas, code slots and
  spacings of CH_MODE and CH_SPACING. The engine applies them at the
  channel's first integration boundary at least ``CMD_LEAD`` samples after
  the write (``engine.rst`` gives the exact rule) and pulses
  ``mode_applied``. In the cycle after that pulse the pending loop fields
  (the loop words, CH_BJ and the pilot replica, secondary-code selection
  and bump-jump enable of CH_MODE) become active on the loop buses, and
  CH_STATUS.APPLY_PENDING, set by the APPLY, clears.
* A ``mode_applied`` pulse of the channel in the 16 cycles from the cycle in
  which the MODE command is on the bus (2 to 17 cycles after the handshake
  cycle) belongs to the MODE that the APPLY replaced, which the engine
  applied in the APPLY's own sample, because a MODE applies at least
  ``CMD_LEAD`` samples (25 cycles or more) after it is on the bus. The page
  holds the replaced pending set through these 16 cycles, and the pulse
  makes it active on the loop buses in the next cycle. The new set stays
  pending and CH_STATUS.APPLY_PENDING stays set. A further APPLY inside the
  window starts a new window of 16 cycles and keeps the set that was pending
  before the first APPLY, because the MODE that it replaces can no longer
  apply. The replaced set is dropped when it has been taken, when the window
  ends or when a START is accepted, and a pulse in the window with no
  replaced set is ignored. A pulse 1 cycle after the handshake cycle makes
  the previous pending set active before the new one is stored.
* CH_CMD.START sends the START command with the shadow set. The page acts
  on it only when the engine reports it accepted, with a ``run_valid`` pulse
  of the channel in the cycle after the command is on the bus (3 cycles
  after the handshake cycle). From the next cycle, 4 cycles after the
  handshake cycle, the loop fields of the shadow set as they were at the
  START write are active on the loop buses and the pending set is
  discarded. A ``mode_applied`` pulse of the channel in the cycle of the
  report, or later with no pending set, has no effect. The shadow set is
  read in the cycle of the report, which is safe because the next register
  write is performed one cycle later at the earliest.
* A START that the engine refuses as late (``start_late_valid``) changes
  nothing in the page but CH_STATUS.START_LATE, and one that it refuses for
  its run tag (event 0x16) nothing but CH_STATUS.RUN_REFUSED. The active loop fields stay
  as they were, and a pending set stays pending until the ``mode_applied``
  pulse of the MODE that the engine kept.
* On a channel that is not running, the pending set waits until the engine
  applies the MODE at the channel's first sample, or until a START replaces
  it.

**Global set.** The global shadow set is MEAS_PERIOD, PPS_MODE, ACQ_SPAN and
ACQ_DWELLS.

* MEAS_CTRL.APPLY copies the shadow set into the pending set and raises
  ``global_pending``, with the pending period on ``global_period``.
  MEAS_STATUS.APPLY_PENDING shows ``global_pending``.
* ``dm_time`` takes the pending period at the next measurement epoch, or at
  once when measurement epochs are not running (``time.rst``), and pulses
  ``global_applied`` in the cycle after it took the period. In the cycle
  after that pulse PPS_MODE, ACQ_SPAN and ACQ_DWELLS take the pending values
  that were held in the cycle ``dm_time`` took the period, and
  ``global_pending`` falls.
* An APPLY write performed in the cycle in which ``dm_time`` took the period
  or in the cycle of the pulse stays pending, and ``dm_time`` takes it at
  the following epoch, or at once when epochs are not running.
* A measurement start uses the period in force, so firmware applies the
  period before it starts the epochs.

**Mitigation set.** The shadow set of ``dm_ifm`` is IFM_MODE to
IFM_GAIN_HYST (``ifm.rst``).

* IFM_CTRL.APPLY copies the shadow set into the pending set
  (``cfg_pending``) and raises ``cfg_pending_valid``, shown as
  IFM_CTRL.PENDING.
* ``dm_ifm`` takes the pending set in one cycle and pulses ``cfg_taken`` in
  the next, and ``cfg_pending_valid`` falls at the end of the ``cfg_taken``
  cycle.
* An APPLY performed in the cycle in which ``dm_ifm`` took the set or in the
  cycle of ``cfg_taken``, that is with ``cfg_taken`` one or two cycles after
  its handshake cycle, stays pending, and ``dm_ifm`` takes it at its next
  apply point.

The shadow registers always read back the shadow value. The values in force
are seen in the records (the measurement period in the measurement record)
and in the status fields named above.

Code memory window
~~~~~~~~~~~~~~~~~~

Word *i* of the code memory (0 to 13,823) is at byte address 4 *i*. Bit *b*
of the word is chip 32 (*i* - base) + *b* of the code that the word belongs
to, as given in ``codemem.rst``. The window passes each access to the
firmware port of ``dm_codemem`` (``cm_valid``, ``cm_ready``, ``cm_write``,
``cm_addr``, ``cm_wdata``, ``cm_rvalid``, ``cm_rdata``). The request is
presented 3 cycles after the handshake of the access and held until
``cm_ready``. ``dm_codemem`` grants it in a cycle in which no engine fetches,
alternating with the acquisition reads, and answers a read 3 cycles after
the grant. Its largest engine burst is 64 cycles, so a request that meets
one burst and one acquisition read is granted within 65 cycles, and a code
memory read is then answered within 72 cycles of its address handshake.
``codemem.rst`` does not bound the engines' fetches beyond a single burst.
An access to words 13,824 and up is answered SLVERR without reaching the
port.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Register
     - Access
     - Reset
     - Description
   * - 0x10000
     - ID
     - RO
     - 0x444D4731
     - block identifier, "DMG1"
   * - 0x10004
     - VERSION
     - RO
     - 0x00010000
     - [31:16] major 1, [15:0] minor 0
   * - 0x10008
     - CAPS
     - RO
     - build
     - build parameters
   * - 0x1000C
     - CTRL
     - RW
     - 0
     - global control, no field is defined and it reads 0
   * - 0x10010
     - IRQ_STATUS
     - W1C
     - 0
     - interrupt status, bits in the interrupt table
   * - 0x10014
     - IRQ_ENABLE
     - RW
     - 0
     - [22:0] interrupt enables, one per status bit
   * - 0x10018
     - TIME_NOW_LO
     - RO
     -
     - sample count [31:0]
   * - 0x1001C
     - TIME_NOW_HI
     - RO
     - 0
     - sample count [63:32], latched by the last read of TIME_NOW_LO
   * - 0x10020 + 4 *k*
     - SEC_CODE0 to SEC_CODE3
     - RW
     - 0
     - [24:0] secondary code *k*, chip 0 in bit 0, a 1 is the chip value -1
   * - 0x10030
     - TRK_OVERRUN
     - RO
     - 0
     - [15:0] DUMP, dump records lost, [31:16] EVENT, event records lost
   * - 0x10034
     - SYNC_CFG
     - RW
     - 0
     - secondary-code sync configuration, fields in ``sync.rst``

.. list-table:: CAPS
   :header-rows: 1

   * - Bits
     - Field
     - Full build
     - Layout build
   * - [3:0]
     - ENGINES, correlator engines
     - 4
     - 1
   * - [11:8]
     - FFT_LOG2, log2 of the acquisition FFT length
     - 14
     - 12
   * - [18:16]
     - DWELLS, acquisition dwells
     - 4
     - 1

CAPS reads 0x00040E04 in the full build and 0x00010C01 in the layout build.

A read of TIME_NOW_LO returns bits [31:0] of ``sample_index`` in the cycle the
read samples the registers and latches bits [63:32] of the same value into
TIME_NOW_HI. ``sample_index`` is the bus timeline's index, *L* = 1,032 samples
behind the capture, so TIME_NOW reads 0 until the first *L* samples after an
alignment have passed. Firmware reads TIME_NOW_LO and then TIME_NOW_HI to get a
consistent 64-bit count.

SEC_CODE0 to SEC_CODE3 hold the four secondary codes that the loop processor
and the sync unit use. CH_MODE selects one of them for each channel.

SYNC_CFG keeps every bit written and drives ``sync_cfg``. ``dm_regs`` does
not interpret its fields.

TRK_OVERRUN counts the records that the loop processor drops in overload
before they reach a ring. DUMP counts the correlator dumps that found both
entries of their channel occupied (``trk_dump_overrun``), and EVENT counts
the events that found their engine's event FIFO full (``trk_evt_overrun``).
Each pulse is one lost record, and when several engines pulse in one cycle,
every pulse is counted. A pulse in cycle *t* is in the field from cycle
*t* + 1, so a read whose address handshake is in cycle *t* returns it. Each
field stops at 0xFFFF and is cleared only by reset. A loss
that raises either field sets IRQ_STATUS.TRK_OVERRUN. A loss that finds its
field at 0xFFFF leaves the field as it is and does not set the bit. Records
that a ring drops are counted in that ring's RING_DROPS, not here.

Front-end registers
~~~~~~~~~~~~~~~~~~~

The front-end registers configure the input alignment, the DC removal and the
AGC of ``dm_fe`` and show their state. ``fe.rst`` gives what each field does.

.. list-table::
   :header-rows: 1

   * - Address
     - Register
     - Access
     - Reset
     - Description
   * - 0x10040
     - FE_CTRL
     - RW, WO
     - 0x00000004
     - [2:0] PHASE (RW), capture position after the change position, 1 to
       7, and [8] REALIGN (WO), restart the alignment
   * - 0x10044
     - FE_STATUS
     - RO, W1C
     - 0
     - [0] ALIGNED (RO), [6:4] CHANGE_POSITION (RO), [8] ALIGNED_EVENT
       (W1C), [9] AGC_WINDOW (W1C)
   * - 0x10048
     - FE_DC
     - RW
     - 0x00001001
     - [0] ENABLE, [1] FREEZE, [12:8] SHIFT, the estimator time constant
   * - 0x1004C
     - FE_DC_EST
     - RO
     - 0
     - [5:0] I estimate, [13:8] Q estimate, signed, one fractional bit
   * - 0x10050
     - FE_AGC_CTRL
     - RW
     - 0x2000060C
     - [4:0] WINDOW (log2 of the window in samples), [11:8] THRESHOLD,
       [16] FREEZE, [17] MANUAL, [29:24] MANUAL_GAIN
   * - 0x10054
     - FE_AGC_TARGET
     - RW
     - 0x00000100
     - [21:0] target count of large components per window
   * - 0x10058
     - FE_AGC_HYST
     - RW
     - 0x00000020
     - [21:0] half width of the dead band around the target
   * - 0x1005C
     - FE_AGC_LIMITS
     - RW
     - 0x00003F00
     - [5:0] GAIN_MIN, [13:8] GAIN_MAX
   * - 0x10060
     - FE_AGC_COUNT
     - RO
     - 0
     - [21:0] count of the last complete window
   * - 0x10064
     - FE_AGC_GAIN
     - RO
     - 32
     - [5:0] gain word sent to the front end (``fe_agc_gain``)

A write of FE_CTRL with REALIGN set pulses ``fe_realign`` two cycles after
the handshake cycle, and the same write also writes PHASE. ALIGNED_EVENT is
set when ``dm_fe`` finishes an alignment and AGC_WINDOW when an AGC window
closes.

Interference mitigation registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The settings registers hold the shadow set of ``dm_ifm``. A write changes
only the shadow. Writing IFM_CTRL with APPLY set copies the whole shadow into
the pending set and sets PENDING, and ``dm_ifm`` takes the pending set by the
apply rule of ``ifm.rst`` and clears PENDING in the cycle after
``cfg_taken``. An APPLY while PENDING is set replaces the pending set. The
reset values of the settings are also the values in force after reset, with
every stage off.

.. list-table::
   :header-rows: 1

   * - Address
     - Register
     - Access
     - Reset
     - Description
   * - 0x10100
     - IFM_MODE
     - RW
     - 0
     - [1:0] BLANK_MODE (0 off, 1 direct, 2 relative, 3 off), [3:2]
       NOTCH_MODE (0 blanker, 1 section 1, 2 section 2, 3 automatic), [5:4]
       GAIN_MODE (0 unity, 1 manual, 2 automatic, 3 unity), [6] RECORD
       (front-end record), [7] EVENTS (event records and IRQ 21)
   * - 0x10104
     - IFM_BLANK
     - RW
     - 0xC7800180
     - [11:0] THRESHOLD, power threshold or floor, [27:20] MULT, multiple of
       the running mean with four fractional bits, [31:28] MEAN_SHIFT
   * - 0x10108
     - IFM_BLANK_WINDOW
     - RW
     - 0x00100008
     - [9:0] PRE, samples blanked before a hot sample, [25:16] POST, samples
       blanked after it
   * - 0x1010C
     - IFM_OVERLOAD
     - RW
     - 0x00045060
     - [7:0] SET and [15:8] CLEAR, blanked fraction of an AGC window in
       1/256 (SET 0 disables overload), [23:16] HOLD, windows below CLEAR
       before blanking resumes
   * - 0x10110
     - IFM_NOTCH_A
     - RW
     - 0x370F67A8
     - [3:0] POLE, [7:4] AVG, [12:8] STEP_ACQ, [15:13] POLE_ACQ, [20:16]
       STEP_TRK, [31:24] HOLD, used by both sections (``ifm_notch.rst``)
   * - 0x10114
     - IFM_NOTCH_B
     - RW
     - 0x00280050
     - [15:0] SET and [31:16] CLEAR, detection thresholds, signed, in the
       format of the power ratio
   * - 0x10120
     - IFM_GAIN
     - RW
     - 0x0C0C0100
     - [11:0] GAIN_MANUAL, eight fractional bits, [21:16] GAIN_THRESHOLD,
       [28:24] GAIN_WINDOW, log2 of the window in samples, 4 to 20
       (clamped)
   * - 0x10124
     - IFM_GAIN_TARGET
     - RW
     - 0x00000100
     - [21:0] TARGET, count of large components per window
   * - 0x10128
     - IFM_GAIN_HYST
     - RW
     - 0x00000020
     - [21:0] HYST, half width of the dead band around the target
   * - 0x10130
     - IFM_CTRL
     - WO, RO
     - 0
     - [0] APPLY (WO), [1] RESTART1 and [2] RESTART2 (WO), restart a
       section's adaptation, [8] PENDING (RO)
   * - 0x10140
     - IFM_STATUS
     - RO
     - 0
     - [0] OVERLOAD (input), [1] DETECT1, [2] INSERT1, [3] DETECT2, [4]
       INSERT2, [9:8] SOURCE, each of the bus sample, [16] RECORD and [17]
       EVENTS in force at the bus, [24] IN_FLIGHT, a set taken and not yet
       at the bus
   * - 0x10144
     - IFM_GAIN_NOW
     - RO
     - 0x00000100
     - [11:0] gain of the bus sample
   * - 0x10148
     - IFM_FREQ
     - RO
     - 0
     - [15:0] section 1 and [31:16] section 2 frequency, signed, 2^-16 of
       the sample rate
   * - 0x1014C
     - IFM_RATIO
     - RO
     - 0
     - [15:0] section 1 and [31:16] section 2 power ratio, signed, 2^-8
       of a factor of two (``ifm_notch.rst``)
   * - 0x10150
     - IFM_BLANKED
     - RO
     - 0
     - blanked bus samples since reset, saturating
   * - 0x10154
     - IFM_SATURATED
     - RO
     - 0
     - saturated bus samples since reset, saturating
   * - 0x10158
     - IFM_EVENTS_LOST
     - RO
     - 0
     - [15:0] event records lost on a full queue since reset, saturating

A write of IFM_CTRL with RESTART1 or RESTART2 set pulses ``notch_restart``
[0] or [1] two cycles after the handshake cycle.

Interrupt
~~~~~~~~~

IRQ_STATUS bits are set by one-cycle events from the units and cleared by
writing 1 (see Access rules). ``irq`` is registered, and in cycle *t* + 1 it
is the OR of IRQ_STATUS AND IRQ_ENABLE in cycle *t*.
A write of 1 to IRQ_STATUS bit *r* (0 to 3) also pulses ``coal_clear[r]``
two cycles after its handshake cycle, which restarts the coalescing count and
timer of ring *r* in ``dm_dma``.

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Set by
   * - [3:0]
     - RING_COAL
     - ring *r* reached its count threshold or timeout (``irq_coal_set``)
   * - [7:4]
     - RING_HALT
     - ring *r* halted on an error response (``irq_halt_set``)
   * - 8
     - SEARCH_DONE
     - an acquisition search finished
   * - 9
     - CAPTURE_DONE
     - an acquisition capture finished
   * - 10
     - ACQ_REFUSED
     - an acquisition command was refused, a late capture included
   * - 11
     - MEAS_LATE
     - a measurement start was refused as late
   * - 12
     - START_LATE
     - a channel start was refused as late
   * - 13
     - PPS_FIRED
     - the PPS fired
   * - 14
     - PPS_SKIPPED
     - a PPS command, or a run of edges of a series, was skipped as late
   * - 15
     - TIME_MARK
     - a time mark was captured
   * - 16
     - EPOCH_DROPPED
     - a measurement epoch was dropped
   * - 17
     - TRK_OVERRUN
     - the loop processor lost a dump or event record and a TRK_OVERRUN field
       rose
   * - 18
     - BJ_JUMP
     - the bump-jump unit requested a jump (``bj_irq_jump``)
   * - 19
     - BJ_VERIFY_FAILED
     - a handoff verification failed (``bj_irq_fail``)
   * - 20
     - SYNC_CHANGE
     - a channel gained or lost secondary-code sync, or its carrier was
       stepped (``sync_irq``)
   * - 21
     - IFM
     - ``dm_ifm`` queued an event record (``irq_event``): a tone detected or
       cleared, or a blanker overload started or ended, with IFM_MODE.EVENTS
       set (``ifm.rst``)
   * - 22
     - RUN_REFUSED
     - a START or STOP was refused because its run tag was still in use
       (``engine.rst``)

Measurement, PPS and time-mark registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Register
     - Access
     - Reset
     - Description
   * - 0x10200
     - MEAS_CTRL
     - WO
     -
     - [0] START, [1] STOP, [2] APPLY
   * - 0x10204
     - MEAS_ORIGIN_LO
     - RW
     - 0
     - epoch origin, sample index [31:0]
   * - 0x10208
     - MEAS_ORIGIN_HI
     - RW
     - 0
     - epoch origin, sample index [63:32]
   * - 0x1020C
     - MEAS_PERIOD
     - RW shadow
     - 0x035A4E90
     - epoch period in samples (reset 56,250,000, 1 s)
   * - 0x10210
     - MEAS_STATUS
     - RO, W1C
     - 0
     - measurement status
   * - 0x10214
     - MEAS_EPOCH
     - RO
     - 0
     - number of the last epoch since the start, dropped epochs included
   * - 0x10218
     - MEAS_DROPPED
     - RO
     - 0
     - [15:0] dropped epochs since the start, saturating
   * - 0x10220
     - PPS_MODE
     - RW shadow
     - 0
     - [1:0] 0 off, 1 free-running, 2 steered, 3 time-mark capture
   * - 0x10224
     - PPS_TIME_FRAC
     - RW
     - 0
     - commanded PPS time, fraction in 2^-32 sample
   * - 0x10228
     - PPS_TIME_LO
     - RW
     - 0
     - commanded PPS time, sample index [31:0]
   * - 0x1022C
     - PPS_TIME_HI
     - RW
     - 0
     - commanded PPS time, sample index [63:32]; the write arms the command
   * - 0x10230
     - PPS_PERIOD
     - RW
     - 0
     - free-running period in samples
   * - 0x10234
     - PPS_WIDTH
     - RW
     - 0
     - pulse width in samples
   * - 0x10238
     - PPS_STATUS
     - RO, W1C
     - 0
     - PPS status
   * - 0x1023C
     - PPS_QERR
     - RO
     - 0
     - quantization error of the last PPS fired, signed, 2^-32 sample
   * - 0x10240
     - TM_STATUS
     - RO, W1C
     - 0
     - time-mark status
   * - 0x10244
     - TM_TIME_LO
     - RO
     - 0
     - time-mark time, sample index [31:0]
   * - 0x10248
     - TM_TIME_HI
     - RO
     - 0
     - time-mark time, sample index [63:32]
   * - 0x1024C
     - TM_TIME_FRAC
     - RO
     - 0
     - time-mark time, fraction in 2^-32 sample
   * - 0x10250
     - PPS_PERIOD_FRAC
     - RW
     - 0
     - free-running period, fraction in 2^-32 sample

Address 0x1021C is unmapped.

.. list-table:: MEAS_STATUS
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Meaning
   * - 0
     - RUNNING
     - RO
     - measurement epochs are running
   * - 1
     - APPLY_PENDING
     - RO
     - a global apply waits for ``dm_time``
   * - 2
     - BUSY
     - RO
     - a start is being checked, epochs are running, or a latch bank still
       holds records
   * - 8
     - START_LATE
     - W1C
     - a measurement start was refused because its origin was less than
       ``MEAS_LEAD`` samples after the write
   * - 9
     - EPOCH_DROPPED
     - W1C
     - an epoch was dropped because both latch banks were full
   * - 10
     - EPOCH
     - W1C
     - a measurement epoch was taken

MEAS_CTRL.START pulses ``meas_start`` with MEAS_ORIGIN on ``meas_origin`` and
the sample index of the write on ``meas_index``. ``dm_time`` refuses a start
whose origin is less than ``MEAS_LEAD`` samples after that index and
otherwise runs epochs at the origin plus multiples of the period in force.
MEAS_CTRL.STOP pulses ``meas_stop``. A START while epochs are running
restarts them. MEAS_CTRL.APPLY is the global apply above. MEAS_PERIOD is
clamped by ``dm_time`` to 562,500 to 56,250,000 samples (10 ms to 1 s) when
it is taken. MEAS_EPOCH and MEAS_DROPPED show ``dm_time``'s counts, which
the measurement records also carry.

.. list-table:: PPS_STATUS and TM_STATUS
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Access
     - Meaning
   * - PPS_STATUS
     - 0
     - ARMED
     - RO
     - a steered command is armed and waits for its time
   * - PPS_STATUS
     - 8
     - FIRED
     - W1C
     - the PPS fired
   * - PPS_STATUS
     - 9
     - SKIPPED
     - W1C
     - a command, or a run of edges of a series, was skipped as late
   * - TM_STATUS
     - 8
     - CAPTURED
     - W1C
     - TM_TIME holds a captured time mark
   * - TM_STATUS
     - 9
     - OVERRUN
     - W1C
     - a time mark arrived while CAPTURED was set and was not stored
   * - TM_STATUS
     - [23:16]
     - MISSED
     - RO
     - time marks closer than 16 cycles to the previous stored mark,
       saturating at 255, cleared by reset

The write of PPS_TIME_HI arms the command held in PPS_TIME_HI, PPS_TIME_LO
and PPS_TIME_FRAC, so firmware writes PPS_TIME_FRAC and PPS_TIME_LO first.
``pps_arm`` pulses two cycles after the handshake cycle of that write, with
the 64.32 time on ``pps_time``, so the PPS unit counts its minimum lead of
K = 16 cycles from the handshake cycle. PPS_QERR is loaded from ``pps_qerr``
when the PPS fires. A time mark is stored in TM_TIME when CAPTURED is clear,
or is being cleared in the same cycle, and sets CAPTURED. A time mark that
finds CAPTURED set and not being cleared sets OVERRUN and leaves TM_TIME as
it is, so the three TM_TIME words always belong to one mark. PPS_PERIOD_FRAC
drives ``pps_period_frac``, and TM_STATUS.MISSED shows the PPS unit's
``tm_missed`` count as it is in the cycle the read samples the registers.

Acquisition registers
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Register
     - Access
     - Reset
     - Description
   * - 0x10400
     - ACQ_CMD
     - WO
     -
     - [0] CAPTURE, [1] SEARCH, a write waits while ``acq_cmd_hold`` is high
   * - 0x10404
     - ACQ_STATUS
     - RO, W1C
     - 0
     - acquisition status
   * - 0x10408
     - ACQ_CAPTURE_LO
     - RW
     - 0
     - capture start, sample index [31:0]
   * - 0x1040C
     - ACQ_CAPTURE_HI
     - RW
     - 0
     - capture start, sample index [63:32]
   * - 0x10410
     - ACQ_CAPTURE_DWELLS
     - RW
     - 1
     - [2:0] dwells to capture, 1 to ``DWELLS``, others refused
   * - 0x10414
     - ACQ_SEARCH
     - RW
     - 0
     - [7:0] SLOT_A, [15:8] SLOT_B, [16] TWO_CODES, [17] BPSK, [18] FLIP
   * - 0x10418
     - ACQ_CENTRE
     - RW
     - 0
     - Doppler centre, signed, 2^-32 cycle per 4.096 Msps sample
   * - 0x1041C
     - ACQ_SPAN
     - RW shadow
     - 0
     - [5:0] half span S in Doppler steps (125 Hz in the full build), 48
       for +/-6 kHz
   * - 0x10420
     - ACQ_DWELLS
     - RW shadow
     - 1
     - [2:0] dwells to search, 0 counts as 1, at most the dwells captured

.. list-table:: ACQ_STATUS
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Meaning
   * - 0
     - TWIDDLE_READY
     - RO
     - the twiddle tables are filled and searches are accepted
   * - 1
     - CAPTURE_BUSY
     - RO
     - a capture is waiting for its start or storing dwells
   * - 2
     - SEARCH_BUSY
     - RO
     - a search runs
   * - 8
     - CAPTURE_DONE
     - W1C
     - a capture finished
   * - 9
     - SEARCH_DONE
     - W1C
     - a search finished and its record was sent
   * - 10
     - REFUSED
     - W1C
     - a capture or search command was refused
   * - 11
     - CAPTURE_LATE
     - W1C
     - a capture was refused because its start was less than ``ACQ_LEAD``
       samples after the write

ACQ_CMD.CAPTURE pulses ``capture_start`` with ACQ_CAPTURE on
``capture_index``, ACQ_CAPTURE_DWELLS on ``capture_dwells`` and the sample
index of the write on ``acq_cmd_index``. ACQ_CMD.SEARCH pulses
``search_start`` with the fields of ACQ_SEARCH and ACQ_CENTRE. FLIP adds the
hypothesis of a sign change at the code epoch to every dwell, at no cost in
search time. With FLIP the mean cell power of the record rises by up to half
(``acq.rst``), so the peak to mean ratio of a FLIP search is not comparable
with one without it. While
``acq_cmd_hold`` is high, an ACQ_CMD write waits as described under
Transfers and timing. A search uses
the active ACQ_SPAN and ACQ_DWELLS, which follow the global shadow rules.
``acq.rst`` gives the rules by which ``dm_acq`` refuses a command and the
ranges it accepts.

DMA ring registers
~~~~~~~~~~~~~~~~~~

Ring *r* (0 measurement, 1 correlator dump, 2 acquisition, 3 event) has its
registers at 0x10600 + 0x40 *r* + offset. ``dma.rst`` gives the ring rules.

.. list-table::
   :header-rows: 1

   * - Offset
     - Register
     - Access
     - Reset
     - Description
   * - 0x00
     - RING_BASE_LO
     - RW
     - 0
     - [31:12] base address bits [31:12], 4 KB aligned
   * - 0x04
     - RING_BASE_HI
     - RW
     - 0
     - [7:0] base address bits [39:32]
   * - 0x08
     - RING_SIZE
     - RW
     - 0
     - [4:0] k, a ring of 2^k slots (1 to 16)
   * - 0x0C
     - RING_CTRL
     - RW, WO
     - 0
     - [0] ENABLE (RW), [1] RESTART (WO, clears a halt)
   * - 0x10
     - RING_CONS
     - RW
     - 0
     - consumer index C, free-running
   * - 0x14
     - RING_PROD
     - RO
     - 0
     - producer index P
   * - 0x18
     - RING_ALLOC
     - RO
     - 0
     - allocation index A
   * - 0x1C
     - RING_DROPS
     - RO
     - 0
     - records dropped, cumulative, wrapping
   * - 0x20
     - RING_STATUS
     - RO
     - 0x2
     - [0] HALTED, [1] STOPPED, [3:2] RESP, the response that halted the ring
   * - 0x24
     - RING_FAIL
     - RO
     - 0
     - index of the record whose error response halted the ring
   * - 0x28
     - RING_COAL_COUNT
     - RW
     - 0
     - [15:0] interrupt count threshold, 0 disables the count rule
   * - 0x2C
     - RING_COAL_TIME
     - RW
     - 0
     - interrupt timeout in samples, 0 disables the timeout rule

A write of RING_CTRL with RESTART set pulses ``ring_restart[r]`` in the cycle
after the write, and the same write also writes ENABLE from bit 0.
RING_STATUS.STOPPED reads 1 after reset, because the ring is disabled. Base and size may be changed
only while the ring is disabled and STOPPED reads 1. A write of RING_CONS
reaches ``ring_cons`` at the end of the cycle after its handshake cycle.
RING_PROD, RING_ALLOC, RING_DROPS, RING_STATUS and RING_FAIL show the
registered outputs of ``dm_dma``.

Channel pages
~~~~~~~~~~~~~

Channel *c* has its page at 0x11000 + 0x80 *c* + offset.

.. list-table::
   :header-rows: 1

   * - Offset
     - Register
     - Access
     - Reset
     - Description
   * - 0x00
     - CH_CMD
     - WO
     -
     - [0] START, [1] STOP, [2] SLEW, [3] APPLY
   * - 0x04
     - CH_STATUS
     - RO, W1C
     - 0
     - channel status
   * - 0x08
     - CH_MODE
     - RW shadow
     - 0
     - replicas, code slots, secondary code, bump-jump
   * - 0x0C
     - CH_SPACING
     - RW shadow
     - 0
     - [15:0] E spacing, [31:16] VE spacing, 2^-16 chip
   * - 0x10
     - CH_BJ
     - RW shadow
     - 0
     - [15:0] bump-jump configuration, passed to ``dm_bj``
   * - 0x14
     - CH_LOOP_CTRL
     - RW shadow
     - 0
     - loop word 0, fields in ``trk.rst``
   * - 0x18
     - CH_DLL_K1
     - RW shadow
     - 0
     - loop word 1, [15:0] MANT, [20:16] EXP
   * - 0x1C
     - CH_DLL_K2
     - RW shadow
     - 0
     - loop word 2, [15:0] MANT, [20:16] EXP
   * - 0x20
     - CH_PLL_K1
     - RW shadow
     - 0
     - loop word 3, [15:0] MANT, [20:16] EXP
   * - 0x24
     - CH_PLL_K2
     - RW shadow
     - 0
     - loop word 4, [15:0] MANT, [20:16] EXP
   * - 0x28
     - CH_PLL_K3
     - RW shadow
     - 0
     - loop word 5, [15:0] MANT, [20:16] EXP
   * - 0x2C
     - CH_FLL_K1
     - RW shadow
     - 0
     - loop word 6, [15:0] MANT, [20:16] EXP
   * - 0x30
     - CH_LOCK_CFG
     - RW shadow
     - 0
     - loop word 7, lock thresholds and counts
   * - 0x34
     - CH_OVR_CODE_RATE
     - RW shadow
     - 0
     - loop word 8, override code rate, 2^-32 chip per sample
   * - 0x38
     - CH_OVR_CARR_RATE
     - RW shadow
     - 0
     - loop word 9, override carrier rate, 2^-32 cycle per sample, signed
   * - 0x3C
     - CH_START_LO
     - RW
     - 0
     - start sample index [31:0]
   * - 0x40
     - CH_START_HI
     - RW
     - 0
     - start sample index [63:32]
   * - 0x44
     - CH_START_FRAC
     - RW
     - 0
     - start chip fraction F, 2^-32 chip
   * - 0x48
     - CH_START_POS
     - RW
     - 0
     - [11:0] start chip C, [16:12] start code count K
   * - 0x4C
     - CH_START_SEC
     - RW
     - 0
     - [15:0] start secondary count N
   * - 0x50
     - CH_START_CARR
     - RW
     - 0
     - start carrier fraction, 2^-32 cycle
   * - 0x54
     - CH_CODE_RATE
     - RW
     - 0
     - start code rate, 2^-32 chip per sample
   * - 0x58
     - CH_CARR_RATE
     - RW
     - 0
     - start carrier rate, 2^-32 cycle per sample, signed
   * - 0x5C
     - CH_SLEW_FRAC
     - RW
     - 0
     - slew, fraction of a chip, 2^-32 chip
   * - 0x60
     - CH_SLEW_CHIPS
     - RW
     - 0
     - slew, whole chips, signed
   * - 0x64
     - CH_CNO
     - RO
     - 0
     - [9:0] C/N0 in 1/16 dB-Hz
   * - 0x68
     - CH_TRK
     - RO
     - 0
     - [15:0] loop status word
   * - 0x6C
     - CH_LATE
     - RO
     - 0
     - [7:0] loop updates applied late since the last start, wrapping
   * - 0x70
     - CH_BJ_STATUS
     - RO
     - 0
     - [15:0] bump-jump status of the channel (``bj_status``), fields in
       ``bj.rst``
   * - 0x74
     - CH_SYNC_STATUS
     - RO
     - 0
     - [15:0] sync status of the channel (``sync_status``), fields in
       ``sync.rst``

.. list-table:: CH_MODE
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [1:0]
     - PILOT_REPLICA
     - 0 BPSK, 1 BOC(1,1), 2 CBOC(+), 3 CBOC(-)
   * - [3:2]
     - DATA_REPLICA
     - as PILOT_REPLICA
   * - [11:4]
     - PILOT_SLOT
     - pilot code slot, 0 to 131
   * - [19:12]
     - DATA_SLOT
     - data code slot, 0 to 131, of the same code length as the pilot slot
   * - [21:20]
     - SEC_SELECT
     - secondary code register SEC_CODE0 to SEC_CODE3 of the channel
   * - [23:22]
     - reserved
     - reads 0
   * - 24
     - BJ_ENABLE
     - bump-jumping and handoff verification enabled

The coherent length after secondary-code sync is the COH field of
CH_LOOP_CTRL (``trk.rst``), which is in the same shadow set, so it applies
with the loop coefficients that depend on it.

.. list-table:: CH_STATUS
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Meaning
   * - 0
     - RUNNING
     - RO
     - the channel runs
   * - 1
     - START_PENDING
     - RO
     - a START waits to take effect or for its start index
   * - 2
     - SLEW_PENDING
     - RO
     - a SLEW waits in the engine
   * - 3
     - MODE_PENDING
     - RO
     - a MODE waits in the engine
   * - 4
     - CODE_LOCK
     - RO
     - code lock, from the loop status word
   * - 5
     - PHASE_LOCK
     - RO
     - phase lock, from the loop status word
   * - 6
     - APPLY_PENDING
     - RO
     - the pending set waits for the engine's ``mode_applied``
   * - 8
     - START_LATE
     - W1C
     - a START was refused because its start index was less than
       ``START_LEAD`` samples after the write
   * - 9
     - UPDATE_LATE
     - W1C
     - a loop update was applied late
   * - 10
     - RUN_REFUSED
     - W1C
     - a START or STOP was refused because the run tag it would take was
       still live

CH_LOOP_CTRL keeps bits 0 to 6, 8 to 10 and 16 to 27, the coefficient words
CH_DLL_K1 to CH_FLL_K1 keep bits 0 to 20, and CH_LOCK_CFG and the override
rates keep all 32 bits. The other bits read as 0. CH_CNO and CH_TRK show the
channel's loop status word (``trk_status``), CH_LATE the engine's late-update
count (``ch_late_count``), CH_BJ_STATUS and CH_SYNC_STATUS the channel's
words of ``bj_status`` and ``sync_status``, and bits 0 to 3 of CH_STATUS the
engine's channel state (``ch_state``). These are the input values in the
cycle the read samples the registers. A write of CH_MODE stores bits [21:0]
and 24, and bits [23:22] read 0. ``ch_pilot_replica`` carries the active
PILOT_REPLICA, which follows the shadow-set rules with CH_BJ and BJ_ENABLE.

A write of CH_CMD with one command bit set sends one command on the engine
command bus two cycles after its handshake cycle, with the channel number,
the operation, the sample index of the write and the operands of the
channel's page as they are before the write. With *t0(c)* the cycle in
which ``sample_valid`` presents sample *c*, a handshake cycle in sample *c*
therefore puts the command on the bus in cycles *t0(c)* + 2 to *t0(c)* + 9,
the window in which ``engine.rst`` takes a command of sample *c*.

.. list-table::
   :header-rows: 1

   * - Bit
     - Command
     - ``cmd_op``
     - Effect in ``dm_regs``
   * - 0
     - START
     - 1
     - when the engine accepts it, the loop fields of the shadow set become
       active and a pending set is discarded
   * - 1
     - STOP
     - 2
     - none
   * - 2
     - SLEW
     - 3
     - none
   * - 3
     - APPLY
     - 4 (MODE)
     - the shadow set becomes pending

Every command carries all operands: ``cmd_start_index`` from CH_START,
``cmd_code_phase`` = {N, K, C, F} from CH_START_SEC, CH_START_POS and
CH_START_FRAC, ``cmd_carr_phase`` from CH_START_CARR, ``cmd_code_rate`` and
``cmd_carr_rate`` from CH_CODE_RATE and CH_CARR_RATE, ``cmd_slew`` =
{CH_SLEW_CHIPS, CH_SLEW_FRAC}, and ``cmd_mode`` with CH_MODE [19:0] in bits
[19:0], CH_SPACING in bits [51:20] and zero in bits [63:52]. ``engine.rst``
gives what each command does in the engine, its leads and the limits of its
operands. ``dm_regs`` does not check them. START_LATE is set by the engine's
``start_late`` pulse for the channel, UPDATE_LATE by an engine event with
code 0x15 for the channel and RUN_REFUSED by an engine event with code 0x16
for the channel. IRQ_STATUS.START_LATE is set by every ``start_late`` pulse
and IRQ_STATUS.RUN_REFUSED by every engine event with code 0x16.

``dm_regs`` does not check the start index. It takes the engine's
``run_valid`` and ``start_late`` reports of each START (``engine.rst``), and
the loop fields of a START become active only when the engine accepts it, as
given under "Shadow sets". The ``run_valid`` pulses also tell ``dm_trk``
which STARTs and STOPs the engine accepts, so a refused START restarts
nothing.

Sync slews
~~~~~~~~~~

``dm_sync`` asks for a slew of whole code periods on one channel with a
request that it holds, with ``sync_slew_channel`` and ``sync_slew_chips``,
until ``sync_slew_ready``. ``dm_regs`` sends the request on the engine
command bus at the end of the command window of a sample in which no
firmware command is sent, so it never meets a firmware command there.

The request is examined in cycle *t0(c)* + 8, the last cycle in which a
write with its handshake cycle in sample *c* (cycles *t0(c)* to
*t0(c)* + 7) is decoded. It is taken when ``sync_slew_valid`` is high in
that cycle and the request is either void, or free with no CH_CMD write of
sample *c* sending a command. A CH_CMD write that sends nothing (no command bit,
several bits, or a page that the build lacks) does not hold it back.
``sync_slew_ready`` comes from a register and is high for one cycle,
*t0(c)* + 9, which is the handshake cycle, and a SLEW of a free request is on
the command bus in the same cycle. A free request that meets a firmware
command in its sample waits for the next sample without one. At most one request is
taken in a sample.

A request is void when ``trk_stale`` of its channel is 1 in cycle
*t0(c)* + 8, because it was made from a dump of a run that an accepted START
or STOP has ended. ``trk_stale`` is set two cycles after the command is on
the bus and stays set until the START dump of the new run, at least 60
samples later (``trk.rst``), so a request of the old run is void at its next
examination. A void request is taken in any sample, with or without a
firmware command, and discarded: nothing is sent and nothing is counted,
because no record is lost. A START that the engine refuses does not make a
request void.

A request that is not void is free unless a firmware SLEW of its channel has
not applied: SLEW_PENDING of the channel in ``ch_state`` is 1 in cycle
*t0(c)* + 8, or a CH_CMD write of sample *c* - 1 sent a SLEW of the channel.
A request that is not free waits, so a sync slew never replaces a firmware
SLEW. A firmware SLEW sent while a sync slew is pending in the engine still
replaces it.

.. list-table::
   :header-rows: 1

   * - Signal
     - Value of a sync slew
   * - ``cmd_channel``
     - ``sync_slew_channel``
   * - ``cmd_op``
     - 3 (SLEW)
   * - ``cmd_index``
     - *c*, the sample in whose window the SLEW is sent
   * - ``cmd_slew``
     - {``sync_slew_chips``, 32'd0}, whole chips and zero fraction
   * - ``cmd_start_index``, ``cmd_code_phase``, ``cmd_carr_phase``,
       ``cmd_code_rate``, ``cmd_carr_rate``, ``cmd_mode``
     - from the channel's page as a firmware command forms them, with the
       page as it is in cycle *t0(c)* + 8, which includes every page write
       whose handshake cycle is *t0(c)* + 6 or earlier

A sync slew has no effect in ``dm_regs``, and CH_SLEW_FRAC and CH_SLEW_CHIPS
keep their values. In the engine it is an ordinary SLEW: it is due at
*c* + ``SLEW_LEAD``, and a later SLEW of the channel, from firmware or from
``dm_sync``, replaces it while it is pending. A STOP or START of the channel
clears it as it clears any pending SLEW. A request for a channel whose page
the build lacks is never held, is taken in the same way and sends nothing.

Connections of dm_regs
~~~~~~~~~~~~~~~~~~~~~~

Configuration outputs are registers and hold their value. Command outputs
are one-cycle pulses with operands that are valid in the pulse cycle. Status
inputs are levels, and event inputs are one-cycle pulses. Per-channel buses
hold channel *c* at field *c*, lowest first, and per-engine buses hold
engine *e* at field *e*.

.. list-table::
   :header-rows: 1

   * - Signals
     - Dir
     - Peer
     - Description
   * - ``s_axil_*``
     - slave
     - top
     - AXI4-Lite port of the block
   * - ``sample_valid``, ``sample_index[63:0]``
     - in
     - ``dm_fe``
     - sample strobe, for the sync slew window, and sample count, for
       TIME_NOW and the sample index of a write
   * - ``cm_valid``, ``cm_ready``, ``cm_write``, ``cm_addr[13:0]``,
       ``cm_wdata[31:0]``, ``cm_rvalid``, ``cm_rdata[31:0]``
     - master
     - ``dm_codemem``
     - code memory window, a request held until ``cm_ready``, one
       ``cm_rvalid`` for each read and no response to a write
   * - ``cmd_valid``, ``cmd_channel[4:0]``, ``cmd_op[2:0]``,
       ``cmd_index[63:0]``, ``cmd_start_index[63:0]``,
       ``cmd_code_phase[64:0]``, ``cmd_carr_phase[31:0]``,
       ``cmd_code_rate[31:0]``, ``cmd_carr_rate[31:0]``, ``cmd_slew[63:0]``,
       ``cmd_mode[63:0]``
     - out
     - engines
     - engine command bus, broadcast
   * - ``ch_state[32 ENGINES]``, ``ch_late_count[64 ENGINES]``
     - in
     - engines
     - four state bits and an 8-bit late-update count per channel
   * - ``mode_applied_valid``, ``mode_applied_channel``,
       ``start_late_valid``, ``start_late_channel``, ``run_valid``,
       ``run_channel``, ``ev_valid``, ``ev_channel``, ``ev_code``
     - in
     - engines
     - per-engine event pulses
   * - ``trk_status[511:0]``
     - in
     - ``dm_trk``
     - 16-bit loop status word per channel
   * - ``trk_dump_overrun[ENGINES]``, ``trk_evt_overrun[ENGINES]``
     - in
     - ``dm_trk``
     - per-engine pulses, one for each dump or event record lost
   * - ``ch_loop_cfg[10239:0]``
     - out
     - ``dm_trk``
     - active loop words, word *w* of channel *c* at bit 320 *c* + 32 *w*
   * - ``ch_bj_cfg[511:0]``, ``ch_bj_enable[31:0]``
     - out
     - ``dm_bj``
     - active CH_BJ and BJ_ENABLE per channel
   * - ``ch_pilot_replica[63:0]``
     - out
     - ``dm_bj``
     - active PILOT_REPLICA per channel
   * - ``bj_status[511:0]``, ``sync_status[511:0]``
     - in
     - ``dm_bj``, ``dm_sync``
     - 16-bit status word per channel, shown in CH_BJ_STATUS and
       CH_SYNC_STATUS
   * - ``bj_irq_jump``, ``bj_irq_fail``, ``sync_irq``
     - in
     - ``dm_bj``, ``dm_sync``
     - event pulses for IRQ_STATUS bits 18 to 20
   * - ``sync_cfg[31:0]``
     - out
     - ``dm_sync``
     - SYNC_CFG
   * - ``sync_slew_valid``, ``sync_slew_ready``,
       ``sync_slew_channel[4:0]``, ``sync_slew_chips[31:0]``
     - in, out, in, in
     - ``dm_sync``
     - whole-period slew request, sent on the engine command bus as a SLEW
   * - ``trk_stale[31:0]``
     - in
     - ``dm_trk``
     - an accepted START or STOP has ended the channel's run and the new
       run's START dump has not been taken, per channel
   * - ``ch_sec_sel[63:0]``
     - out
     - ``dm_trk``, ``dm_sync``
     - active SEC_SELECT per channel
   * - ``sec_code[99:0]``
     - out
     - ``dm_trk``, ``dm_sync``
     - SEC_CODE0 to SEC_CODE3, 25 bits each
   * - ``meas_start``, ``meas_origin[63:0]``, ``meas_index[63:0]``,
       ``meas_stop``
     - out
     - ``dm_time``
     - measurement start and stop
   * - ``global_pending``, ``global_period[31:0]``, ``global_applied``
     - out, out, in
     - ``dm_time``
     - global apply
   * - ``meas_running``, ``meas_busy``, ``meas_epoch_number[31:0]``,
       ``meas_dropped_count[15:0]``, ``meas_epoch``, ``meas_late``,
       ``meas_dropped``
     - in
     - ``dm_time``
     - measurement status and events
   * - ``pps_mode[1:0]``, ``pps_time[95:0]``, ``pps_arm``,
       ``pps_period[31:0]``, ``pps_period_frac[31:0]``, ``pps_width[31:0]``
     - out
     - PPS unit
     - active PPS mode, commanded time {HI, LO, FRAC}, arming pulse, period,
       period fraction, width
   * - ``pps_armed``, ``pps_fired``, ``pps_skipped``, ``pps_qerr[31:0]``,
       ``tm_valid``, ``tm_time[95:0]``, ``tm_missed[7:0]``
     - in
     - PPS unit
     - PPS and time-mark status and events, tied inactive until the unit is
       built
   * - ``capture_start``, ``capture_index[63:0]``, ``capture_dwells[2:0]``,
       ``search_start``, ``search_slot_a[7:0]``, ``search_slot_b[7:0]``,
       ``search_two_codes``, ``search_bpsk``, ``search_flip``,
       ``search_centre[31:0]``,
       ``acq_cmd_index[63:0]``
     - out
     - ``dm_acq``
     - acquisition commands
   * - ``acq_half_span[5:0]``, ``acq_dwells[2:0]``
     - out
     - ``dm_acq``
     - active ACQ_SPAN and ACQ_DWELLS
   * - ``twiddle_ready``, ``capture_busy``, ``search_busy``,
       ``capture_done``, ``search_done``, ``cmd_refused``, ``capture_late``
     - in
     - ``dm_acq``
     - acquisition status and events
   * - ``acq_cmd_hold``
     - in
     - ``dm_acq``
     - ``cmd_hold``, no acquisition command pulse in the next cycle (level),
       holds ACQ_CMD writes
   * - ``ring_base``, ``ring_size``, ``ring_enable``, ``ring_restart``,
       ``ring_cons``, ``coal_count``, ``coal_time``, ``coal_clear``
     - out
     - ``dm_dma``
     - ring configuration, as in ``dma.rst``
   * - ``ring_prod``, ``ring_alloc``, ``ring_drops``, ``ring_halted``,
       ``ring_stopped``, ``ring_fail``, ``ring_resp``, ``irq_coal_set``,
       ``irq_halt_set``
     - in
     - ``dm_dma``
     - ring status and events, as in ``dma.rst``
   * - ``irq``
     - out
     - top
     - interrupt

Verification
~~~~~~~~~~~~

``dv/checkers/dm_regs_checker.sv``, bound by ``dv/checkers/dm_regs_bind.sv``,
asserts the AXI4-Lite and code memory handshakes, the register response
latencies and the sync slew rules: a request held until ``sync_slew_ready``,
``sync_slew_ready`` only in cycle *t0(c)* + 9 and, for a request that is not
void, never within seven cycles after a command on the bus, a SLEW of the requested channel, chips and
sample index in the same cycle, or no command for a page that the build
lacks or a void request, and no SLEW while the channel's SLEW_PENDING was set.
It also asserts that an ACQ_CMD write is answered in
the cycle after the first cycle of its execute stage with ``acq_cmd_hold``
low and not before, and that no ``capture_start`` or ``search_start`` pulse
follows a cycle with ``acq_cmd_hold`` high. For the mitigation set it asserts
that ``cfg_pending`` changes only after an APPLY, that ``cfg_taken`` comes only
while a set is pending, that ``cfg_pending_valid`` falls only after
``cfg_taken``, and that a ``notch_restart`` pulse lasts one cycle. Its cover
points require a take, an APPLY over a pending set, an APPLY in the cycle of
``cfg_taken`` and a restart pulse.

The unit testbench ``dv/unit/regs`` drives ``dm_regs`` of a two-engine build
(16 channels) with an eight-cycle sample strobe, random page writes and
CH_CMD writes to all 32 pages (one, none or several command bits), a
``dm_sync`` stand-in that raises slew requests for random channels, absent
pages included, and random SLEW_PENDING and ``trk_stale`` bits. A model
written from this document predicts, cycle by cycle, every command on the bus
with all its operands, the cycle of every
``sync_slew_ready``, and the active PILOT_REPLICA after a START. It also
checks SYNC_CFG, PPS_PERIOD_FRAC, TM_STATUS.MISSED, CH_BJ_STATUS,
CH_SYNC_STATUS, the CH_MODE mask and IRQ_STATUS bits 18 to 20 with ``irq``,
and that IRQ_ENABLE keeps bits 0 to 21.
In ``regs_acq_hold`` the testbench raises ``acq_cmd_hold`` in random
stretches instead of sending slew requests, and the model also predicts every
``capture_start`` and ``search_start`` pulse with its operands and
``acq_cmd_index``, and the cycle and response of every write.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Pass condition
   * - ``regs_sync_random``
     - 3,000 accesses with gaps of up to 12 cycles, a request raised in 5% of
       the cycles without one
     - all checks, at least one slew sent, one taken for an absent page, one
       held back by a firmware command, one discarded on a stale channel and
       one held by a pending SLEW
   * - ``regs_sync_busy``
     - gaps of up to 2 cycles, so most samples carry a firmware write, and a
       request raised in 20% of the cycles without one
     - as above
   * - ``regs_sync_restart``
     - a request held by firmware writes across a START of its channel with
       ``trk_stale`` low, a request whose channel turns stale while firmware
       writes fill every sample, a request while SLEW_PENDING is set, a
       request just after a firmware SLEW of its channel, and a request for a
       stale channel
     - all checks, the request across the START sent, each other request
       discarded or held as the model predicts, and at least one discarded in
       a sample with a firmware command and one held
   * - ``regs_acq_hold``
     - 3,000 writes with gaps of up to 3 cycles, half of them to ACQ_CMD
       (one, none or both command bits) and the rest to the acquisition
       operands, an unmapped acquisition offset and the pages of present
       channels, 5% with partial strobes, a register read during 30% of the
       ACQ_CMD writes, and ``acq_cmd_hold`` high for 1 to 61 cycles and low
       for 1 to 13 cycles at a time
     - all checks, every write answered in order in the cycle the model
       predicts, at least one ACQ_CMD write held for 10 cycles or more, one
       held across a change of ``sample_index`` and one read answered while
       a write waits
   * - ``regs_ifm``
     - the mitigation block: reset values, six unused offsets (written, then
       read as 0 with OKAY), 40 random
       shadow writes with random reserved bits, APPLY with and without
       shadow writes after it, a second APPLY with ``cfg_taken`` one to four
       cycles after its handshake cycle, RESTART1 and RESTART2 with and
       without APPLY, random ``status`` values, and ``irq_event`` with
       IRQ_STATUS bit 21
     - all checks: every shadow read back masked to its fields, the reset
       values equal to ``DM_IFM_CFG_RESET``, ``cfg_pending`` equal to the
       settings layout of the applied shadow, PENDING and
       ``cfg_pending_valid`` set by APPLY and cleared by a take, a second set
       that stays pending when ``cfg_taken`` comes one or two cycles after
       the handshake cycle, ``notch_restart`` only in the second cycle after
       the handshake cycle, every status register from its field, and at
       least 8 applies, 3 restarts and 20 status reads
