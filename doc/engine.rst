Correlator engine
=================

An engine is one ``dm_nco`` and one ``dm_corr`` and serves eight channels.
Channel 8 *e* + *s* of engine *e* (parameter ``ENGINE``) is processed in slot
*s* of every sample. In its turn a channel's code and carrier NCOs are read,
the pending commands that are due are applied, the replica phase of the
sample is formed, the NCOs are advanced by their rates and written back. The
six tap levels, the carrier table index and the sample then pass to
``dm_corr``, which wipes off the carrier, multiplies by the tap levels and
adds the products into the channel's six complex accumulators. When a sample
starts a new integration, the old sums leave on the dump port.

``dm_nco`` is split into ``dm_nco`` (dump headers, latch and the wiring of
the others), ``dm_nco_control`` (decisions and operand registers around the
intake), ``dm_nco_intake`` (update intake, pending registers, control state,
threshold compares and swap-set targets), ``dm_nco_stage`` (command arrival
and staging), ``dm_nco_run`` (issue counts and run tags),
``dm_nco_events`` (refused starts and the event queue),
``dm_nco_phase`` (NCO state and arithmetic), ``dm_nco_window`` (code windows
and fetches), ``dm_nco_replica`` (tap phases, subcarriers and levels) and
``dm_nco_slew`` (slew normalization).
``dm_corr`` contains the wipe-off and the products, and ``dm_corr_acc`` the
accumulator bank and the dump port.

Notation
--------

All numbers are two's complement unless marked unsigned. For a channel, *L*
is the code length (4,092 for pilot code slots 0 to 99, 1,023 for slots 100
to 131) and *S* the secondary period in codes (25 for *L* = 4,092, 20 for
*L* = 1,023). *n* is a sample index and *t0(n)* the cycle in which
``sample_valid`` presents sample *n* (its slot 0). ``a mod m`` is the
remainder in 0 to *m* - 1, and ``floor`` rounds toward minus infinity.

Slot pipeline
-------------

The engine keeps the sample, its index and ``latch_now`` in hold registers
that load in the strobe cycle, so they hold sample *n* from cycle
*t0(n)* + 1 to *t0(n+1)*. Stage *k* of channel *s* for sample *n* runs in
cycle *t0(n)* + 1 + *s* + *k*. A state field is read and written back within
one turn of eight cycles, so a channel's next turn always sees its own
results and no forwarding is needed.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - N0
     - split 64-bit compares of the sample index against every threshold
   * - N1
     - read control state and pending flags; combine the compares;
       boundary, start, stop and apply decisions; clear consumed pending
       registers; integration length; status pulses
   * - N2
     - chip fraction plus slew fraction; new rates, mode and counts;
       carrier fraction advance
   * - N3
     - jump; chip fraction plus code rate (written back); chip sum; carrier
       cycle advance
   * - N4
     - chip correction into 0 to *L* - 1; code-count sum; tap fractions
   * - N5
     - chip advance and epoch crossing (written back); code-count
       correction; secondary-count sum; wanted window chips; subcarrier
       signs
   * - N6
     - code-count advance (written back); window update or swap; swap-set
       retarget
   * - N7
     - secondary-count advance (written back); window read and tap levels;
       dump header; latch record
   * - A
     - ``dm_corr``: dump read of the old sums; four 6 x 6 products of the
       wipe-off
   * - B
     - wiped sample components
   * - C
     - twelve tap products
   * - D
     - accumulator read
   * - E
     - accumulator add and write

Stage A is cycle *t0(n)* + 9 + *s*. The dump port and the latch port are
registered, so a dump taken at sample *n* appears at cycle *t0(n)* + 10 + *s*
and a latch record of sample *n* at cycle *t0(n)* + 9 + *s*.

Channel state storage
---------------------

Every state array of the engine is held in flops, each below 4,096 bits. The
NCO state of each channel is read and written in every sample, and the
pending registers are also written by the update port at any time and by
the command commit for all channels at once. A single-port RAM gives eight
accesses per sample, which is half of what the eight reads and eight writes
need, and a two-entry-wide RAM with alternating cycles would still leave no
cycle for the command writes. The arrays (about 210 bits of NCO state, 220
bits of dump header, 280 bits of pending start and 400 bits of staged
commands per channel) are small enough that flops cost less than the extra
control.

Code NCO
--------

Per channel the code NCO holds the chip fraction *F* (32 bits unsigned,
2^-32 chip), the chip count *C* (12 bits, 0 to *L* - 1), the code count *K*
(5 bits, 0 to *S* - 1, the position in the secondary period) and the
secondary count *N* (16 bits). The rate *R* is 32 bits unsigned in 2^-32 chip
per sample. The total code phase is the integer

  Phi = ((N *S* + K) *L* + C) 2^32 + F,

taken modulo *M* = 2^16 *S* *L* 2^32, so the 16-bit *N* wraps and the
phase has no other edge. Advancing by the rate is Phi + *R*: *F* + *R* carries
into *C*, *C* wraps from *L* - 1 to 0 with a carry into *K*, and *K* wraps from
*S* - 1 to 0 with a carry into *N*.

*P(n)* is the phase used for the replica of sample *n*. A move (slew or jump)
applied at sample *n* changes that phase before it is used, *P'(n)* =
*P(n)* + move (modulo *M*), and the next phase is *P(n+1)* = *P'(n)* + *R*
with the rate in force from sample *n* on. Where no move applies, *P'(n)* =
*P(n)*.

Carrier NCO
-----------

Per channel the carrier NCO holds a fraction (32 bits unsigned, 2^-32 cycle)
and a cycle count (32 bits signed), together a 64-bit phase, and a rate (32
bits signed, 2^-32 cycle per sample). Each sample the 64-bit phase gains the
rate sign-extended to 64 bits, modulo 2^64. Moves do not touch the carrier.
The carrier phase reported in latch records is bits [63:16] of the 64-bit
phase, the cycle count and the top 16 bits of the fraction, in 2^-16 cycle.
The wipe-off of sample *n* uses the phase before that sample's advance.

Integrations and dumps
----------------------

A sample *n* of a running channel is a crossing sample when the advance from
*P'(n-1)* to *P(n)* carries *C* from *L* - 1 to 0. Because *R* is below one
chip per sample, at most one code epoch is crossed per sample. Sample *n* is a
boundary when it is a crossing sample, when it is the first sample of the
run, or when the integration that contains sample *n* - 1 already holds
262,143 samples (the length cap). A boundary sample is the first sample of a
new integration, and its product goes into the new sums. Except at the first
sample of a run, the old integration (samples from its first sample to
*n* - 1) is dumped at the boundary.

A move applied at sample *n* does not make *n* a crossing sample, because the
crossing test looks only at the advance into *n*. The end of every integration
is therefore the first code-epoch boundary after its phase once its moves have
applied, and no integration covers more than one code epoch. When a crossing
and the length cap meet in one sample, the sample counts as a crossing.

An integration is partial when it is the first of a run, when its moves
combined are not a whole number of code periods (a jump is never whole), or
when it ends at the length cap. Partial integrations are flagged PARTIAL in
their dump. A slew of a whole number of code periods sets SLEWED but not
PARTIAL.

Each dump carries the flags of the integration's first sample:

.. list-table::
   :header-rows: 1

   * - Bit
     - Flag
     - Set when
   * - 0
     - PARTIAL
     - the integration is partial (above)
   * - 1
     - START
     - the first sample is the first sample of a run
   * - 2
     - MODE_APPLIED
     - a MODE command applied at the first sample
   * - 3
     - LATE_UPDATE
     - a loop update applied late at the first sample
   * - 4
     - JUMPED
     - a jump applied at the first sample
   * - 5
     - SLEWED
     - a slew applied at the first sample
   * - 6
     - GPS
     - *L* is 1,023 during the integration
   * - 7
     - zero
     -

The dump's code phase, code count, secondary count, jump count and slew count
are those of *P'* at the first sample (after its moves). Its rates are those
in force from the first sample on, which stay in force to its end, because
rates change only at boundaries. Its length is the number of samples, 1 to
262,143.

Commands and pending registers
------------------------------

The command port carries one command per ``cmd_valid`` pulse. An engine takes
the commands whose ``cmd_channel[4:3]`` equals ``ENGINE`` and ignores the
others. ``cmd_index`` (*c*) is the sample index of the register write. A
command takes effect for every channel from sample *c* + 1 on, whatever its
arrival cycle and the channel's slot, and in sample *c* every channel still
sees its pending registers as they were before the command. This holds when
``cmd_valid`` falls in cycles *t0(c)* + 2 to *t0(c)* + 9, which the checker
asserts.

The engine stages each command on arrival, per channel and in arrival order,
and commits the staged commands of sample *c* to the pending registers in
cycle *t0(c)* + 9. That cycle ends channel 7's N1 stage of sample *c*, so its
decisions come before the commit, and it is channel 0's N0 stage of sample
*c* + 1, so channel 0 treats a command kind committed there as not yet due,
which it cannot be. Every lead is counted from the command's own
``cmd_index``: a command's thresholds are *c* + ``CMD_LEAD``,
*c* + ``SLEW_LEAD`` and, for the refusal of a START, *c* + ``START_LEAD``.
The engine forms them from its held copy of the sample index, taken one cycle
after slot 0 and held from *t0(c)* + 2 to *t0(c)* + 9. Note that the sample
bus index itself is already *c* + 1 in the last two cycles of the window
(*t0(c)* + 8 and *t0(c)* + 9). The held copy equals ``cmd_index`` for every
command that arrives inside its window, which ``a_command_window`` asserts.
All rules below are stated in sample indices.

Run tags
   Each channel counts the START and STOP commands that it accepts in a
   four-bit issue count, and each run has a four-bit run tag. An accepted
   START or STOP increments the issue count, and a START keeps the new value
   as its tag while it is pending and waiting. When its run begins at *S0*
   the run tag takes the START's tag, and every dump of the run carries it
   on ``dump_run``. In the cycle after an accepted START or STOP arrives,
   ``run_valid`` pulses with the global channel on ``run_channel`` and the
   new issue count on ``run_tag``, which ``dm_trk`` uses to tell old runs
   from new ones (``trk.rst``). At most one command arrives per cycle, so at
   most one engine pulses. Reset clears the issue counts and the run tags.

   Every accepted START and STOP takes a new issue count, also a STOP that
   replaces a pending STOP or reaches a channel that is neither running nor
   holding a START. The count wraps after 16 commands, so a command is
   refused when the tag it would take is still live.

Live tags and refused commands
   A START or STOP of channel *s* that arrives in cycle *t* would take the
   tag *N* = issue count + 1 mod 16. *N* is live in cycle *t* when any of
   these holds:

   * *N* is the run tag of *s*, and ``ch_state`` shows *s* running in cycle
     *t* or in one of the 32 cycles before it. The 32 cycles cover the way
     of the run's last dump into a ``dm_trk`` slot entry.
   * *N* is the tag of the START that *s* holds pending or waiting for its
     *S0* (``ch_state`` bit 1) in cycle *t*.
   * *N* is the tag of an occupied ``dm_trk`` dump entry of *s*, as
     ``trk_slot_tags`` shows it in cycle *t*. ``dm_trk`` drives that port
     from a register of its entry state, so an entry freed by a read in
     cycle *t* - 1 still counts.

   A START whose tag is live (and that is not refused as late) and a STOP
   whose tag is live are refused for the run tag. The channel is not
   touched, as for a late START: its run, pending registers, issue count
   and run tag stay as they were, nothing is staged, and no ``run_valid``
   pulse is sent. An event with code 0x16 (``DM_EVT_RUN_REFUSED``) and
   ``ev_index`` = *c* is sent instead, through the same queue as the late
   START event. A START that is late and whose tag is also live is refused
   as late only.

   A START accepted in the current command window is not in the list,
   because its tag is at most eight commands old. Runs older than the run
   tag ended at least 60 samples before it began, so their dumps are in
   ``dm_trk`` entries or already taken. These rules keep every dump that
   can still reach ``dm_trk`` apart from the channel's tag after any
   accepted command. A channel holds at most four live tags, and each of
   them is released without further commands (the run ends at the next
   boundary after a STOP, a START stops it, and ``dm_trk`` takes every
   entry), so a refused command can always be written again later.

START
   A START whose start index *S0* satisfies *S0* < *c* + ``START_LEAD`` (64)
   is refused as late. The channel is not touched: its run, pending
   registers, issue count and run tag stay as they were, and no ``run_valid``
   pulse is sent. ``start_late_valid`` pulses and an event with code 0x14 and
   ``ev_index`` = *c* is sent. Otherwise the START is accepted, unless it is
   refused for its run tag (above), and it is pending and
   replaces a START that is pending or waiting for its *S0*. The MODE,
   SLEW and STOP commands pending at its arrival are marked older than it.
   Commands take their order from their arrival, also within one sample, and
   a MODE or SLEW that replaces a marked one after the START arrived is not
   marked. A SLEW that arrives after a START that is pending or waiting for
   its *S0* is normalized with *L* and *S* of that START's pilot code slot.
   At the first sample *n* >= *c* + ``CMD_LEAD`` (4) the START takes effect:
   a running channel stops without a dump (its integration is discarded), and
   the older commands, the pending update and the pending jump are cleared.
   The channel then waits for *S0*. At sample *S0* the run begins with
   *P(S0)* = the commanded {*N*, *K*, *C*, *F*}, carrier fraction
   ``cmd_carr_phase``, carrier cycle count 0, the commanded rates and mode,
   jump and slew counts 0 and late counter 0. *L* and *S* follow from the
   pilot code slot of that mode and stay fixed for the run. MODE and SLEW
   commands that arrive after a START are held until its run begins.

STOP
   A STOP that is not refused for its run tag replaces a pending STOP and
   takes effect from sample
   *c* + ``CMD_LEAD``. A running channel stops at its first boundary *n_b* >=
   *c* + ``CMD_LEAD``: the dump at *n_b* is emitted normally, sample *n_b* is
   not integrated, and the pending MODE, SLEW, update and jump are cleared. A
   channel that is not running takes the STOP at its first sample >=
   *c* + ``CMD_LEAD``, which cancels a START that is pending or waiting and
   clears the same pending registers. A STOP that is older than a pending
   START (above) cancels nothing and is only cleared. When a START and a STOP
   take effect at the same sample, the START goes first.

   A pending STOP whose boundary *n_b* comes before the START takes effect
   (*n_b* from *c_START* to *c_START* + 3, for a START at *c_START*) still
   ends the run at *n_b*. The dump at *n_b* is emitted with the old run's tag,
   and the pending update and jump and the MODE and SLEW marked older than the
   START are cleared. A MODE or SLEW that arrived after the START stays
   pending and is held for the START's run. The START then takes effect at
   *c_START* + 4 on a channel that is not running and waits for *S0*.

MODE
   A MODE replaces a pending MODE. The spacings are clamped to 0x8000 on
   arrival. A MODE whose pilot or data code slot differs from the mode the
   channel will have before it applies (the mode in force, or the pending
   START's mode when it arrives after a START) is a slot change. An ordinary
   MODE is due at *n* >= *c* + ``CMD_LEAD``. A slot change needs the window
   of the new code and is due at *n* >= *c* + ``SLEW_LEAD`` (64). A slot
   change must keep the code length of the run. A MODE that replaces a slot
   change written in an earlier sample makes a pending SLEW due no earlier
   than *c* + ``SLEW_LEAD``, because the swap set prefetched for the replaced
   slots is discarded and fetched again for the slots the slew will find.

SLEW
   A SLEW replaces a pending SLEW and is due at *n* >= *w* + ``SLEW_LEAD``,
   where *w* is its ``cmd_index``. ``cmd_slew`` is a signed 64-bit move in
   2^-32 chip. The engine normalizes it after its commit (below).

Loop updates from ``dm_trk`` replace a pending update that has not applied.
An update is due at *n* >= ``upd_not_before``. An update presented in cycle
*t* is pending for sample *n* of channel *s* when *t* <= *t0(n)* + *s* - 1.

At every boundary *n_b* of a running channel the pending registers apply in
this order:

1. An ordinary MODE that is due. The mode applied at *n_b* governs sample
   *n_b*.
2. A loop update that is due. Its rates govern the advance from *P'(n_b)*.
   If the previous boundary (the first sample of the integration that ends
   at *n_b*) was already at or after ``upd_not_before``, the update is late:
   LATE_UPDATE is set on the integration that starts at *n_b*, the channel's
   late counter increments and an event with code 0x15 and ``ev_index`` =
   *n_b* is sent. A nonzero jump of the update moves to the pending jump,
   replacing any pending jump there. An update with no jump leaves the
   pending jump as it is.
3. Moves, only when the integration that ends at *n_b* is full: the pending
   jump, a due SLEW and a due slot-change MODE. The slot-change MODE applies
   here, after the update, and its slots govern sample *n_b*. While both a
   SLEW and a slot-change MODE are pending, neither applies until both are
   due, and then they apply together, so the window prefetched for the two of
   them is the one used. At a boundary that ends a partial integration the
   moves stay pending.

At the first sample *S0* of a run, a due ordinary MODE that arrived after the
START applies (step 1). The START's rates are in force, and no
update or move applies there.

An applied jump increments the 8-bit jump count, and an applied slew the
8-bit slew count (both wrap). ``mode_applied_valid`` pulses for each applied
MODE.

Moves
-----

A jump is +2^31 (``upd_jump`` = 1, +0.5 chip) or -2^31 (``upd_jump`` = 2,
-0.5 chip) in 2^-32 chip. A slew is the signed 64-bit ``cmd_slew``. When
several moves apply at one sample their sum is added to Phi modulo *M*. The
move is a whole number of code periods when it is 0 modulo *L* 2^32.

The engine adds a move as mixed-radix digits. The slew's whole part
*W* = ``cmd_slew[63:32]`` (signed) is normalized after its commit as
*U* = *W* + 2^17 *S* *L* if *W* < 0, else *W*, *r* = *U* mod *L*,
*q* = floor(*U* / *L*), *qK* = *q* mod *S*, *qN* = floor(*q* / *S*) mod 2^16.
The slew fraction *f* = ``cmd_slew[31:0]`` adds to *F*, its carry and *r* add
to *C*, and so on up to *N*, each digit brought back into range with a carry
or borrow of one. The result equals Phi + move modulo *M*. Normalization
takes 30 cycles per slew and serves pending slews one at a time, lowest
channel first.

Code windows
------------

Each channel caches three chips of each of its two codes (pilot and data) in
entries indexed by chip mod 3. *L* is a multiple of 3 for both lengths, so the
index runs on across the code wrap. For a replica phase with chip *m* and
fraction *F*, the wanted chips are *m* - 1, *m* and *m* + 1 while
*F* < 2^31, and *m*, *m* + 1 and *m* + 2 once *F* >= 2^31 (all modulo *L*).
In the N6 stage of every turn each entry whose tag differs from its wanted
chip is retagged, marked unfilled and queued for a fetch. A tap lies within
half a chip of the prompt, so it reads either *m* - 1 and *m* or *m* and
*m* + 1, which were wanted already in the previous sample. Chip *m* + 2 is
requested when the prompt passes the middle of chip *m*, half a chip before a
+0.5 chip jump at the next chip boundary can need it.

A START, a slew and a slot-change MODE put the prompt where the window
cannot follow, so each channel also has a swap set of five consecutive chips
per code, prefetched before the move and copied into the window at the
boundary. Its target is:

.. list-table::
   :header-rows: 1

   * - Pending
     - First chip of the swap set
     - Code slots
   * - START (after it took effect)
     - (*C* - 1) mod *L* of the start phase
     - the START's mode
   * - SLEW or slot-change MODE (running channel)
     - (*r* - 1) mod *L*, with *r* = 0 when no slew is pending
     - the slot-change MODE's, else those in force

A move applies at a crossing sample, where *C* = 0 and *F* < *R*. After a
slew (*r*, *f*) and a jump of -0.5, 0 or +0.5 chip, the prompt lies in
chips *r* - 1 to *r* + 1, and the three wanted chips of any such prompt lie in
*r* - 1 to *r* + 3, the five chips of the swap set. After a START the wanted
chips are within *C* - 1 to *C* + 2. The swap set is retargeted in the
channel's N6 stage whenever its target changes, and its entries are then
fetched again.

Fetches use the ``m_code_*`` port. The address of chip *x* of slot *p* is
128 *p* + (*x* >> 5) for *p* < 100 and 9,600 + 32 *p* + (*x* >> 5) for *p* >=
100, and the chip is bit *x* mod 32 of the returned word. Window refills go
before swap-set fetches, lowest channel first, one request per cycle. Window
refills are issued while fewer than 30 fetches are outstanding and swap-set
fetches while fewer than 16 are, so a burst of prefetches never holds back a
refill. A response for an entry that was retagged while its fetch was
outstanding is discarded and the entry is fetched again.

A refill must arrive within half a chip of prompt motion. The budget is the
code memory's bound of 70 cycles for 64 simultaneous fetches, two cycles of
request staging, the window update in N6 and one turn until the read, about
11 samples in all, so the code rate must not exceed 2^27 (0.031 chip per
sample, 1.76 Mchip/s, 1.7 times the nominal rate), which leaves 16 samples
per half chip. The
swap set has 64 samples from the command (for a slew, from the later of the
SLEW and a MODE that replaced a slot change), less 30 cycles of normalization
for each earlier pending slew. A swap-set target that becomes invalid keeps
its last slots and base, because a fetch already selected for it still forms
its address from them, and its response is discarded.

Replicas and taps
-----------------

The pilot taps VE, E, P, L and VL use the phases *P'* + *dv*, *P'* + *de*,
*P'*, *P'* - *de* and *P'* - *dv*, where *de* and *dv* are the E and VE
spacings of the mode (``cmd_mode[35:20]`` and ``[51:36]``, in 2^-16 chip,
clamped to 0x8000) shifted left by 16 into 2^-32 chip. The data prompt tap
uses *P'*. A tap phase has chip *x* (the prompt chip plus the carry of
*F* + spacing, or minus the borrow of *F* - spacing, modulo *L*) and
fraction *u*.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value
   * - chip *c*
     - +1 for code bit 0, -1 for code bit 1
   * - BOC(1,1) sign *sa*
     - +1 when *u* < 2^31, else -1
   * - BOC(6,1) sign *sb*
     - +1 when floor(12 *u* / 2^32) is even, else -1
   * - BPSK (replica 0)
     - 4 *c*
   * - BOC(1,1) (replica 1)
     - 4 *c* *sa*
   * - CBOC(+) (replica 2)
     - *c* (3 *sa* + *sb*)
   * - CBOC(-) (replica 3)
     - *c* (3 *sa* - *sb*)

Every level is -4, -2, 2 or 4. The pilot taps use the pilot replica type and
code (``cmd_mode[1:0]``, ``[11:4]``), and the data tap the data replica type
and code (``[3:2]``, ``[19:12]``). The data code is read at the pilot's chip
*x*, so both slots must have the same length.

The 3:1 weights stand for sqrt(10/11) and sqrt(1/11). The normalized
correlation of the 3:1 replica with the ideal CBOC waveform is
(3 sqrt(10/11) + sqrt(1/11)) / sqrt(10) = 0.99988, a loss of 0.0010 dB in
correlator output power.

Carrier wipe-off
----------------

The table index is *k* = fraction[31:26] of the carrier phase of the sample.
The table is

  cos_lut[k] = round(31 cos(2 pi (k + 0.5) / 64)),
  sin_lut[k] = round(31 sin(2 pi (k + 0.5) / 64)),

so no entry is zero and the magnitude is at most 31. With the 6-bit samples
*I* and *Q* of the sample bus,

  yi = *I* cos_lut[k] + *Q* sin_lut[k],
  yq = *Q* cos_lut[k] - *I* sin_lut[k].

For each tap with level *v* the accumulators gain yi *v* and yq *v*. The
table is written out in ``dm_corr``. The engine unit test computes it from the
formula and compares every sum.

Accumulators
------------

Each channel has twelve 32-bit signed sums: VE, E, P, L, VL and data P, I
and Q of each. The first sample of an integration loads its product, and the
following samples add theirs. A sample value is at most 32 in magnitude, so
\|yi\| and \|yq\| are at most 32 x 31 x 2 = 1,984 and a product at most
7,936. An integration never exceeds 262,143 samples, so a sum never exceeds
2,080,366,848 < 2^31 in magnitude and no sum overflows.

Measurement latch
-----------------

``dm_time`` asserts ``latch_now`` in the eight cycles of the epoch sample
(slot 0 to 7). The engine samples it with the strobe. In its N7 stage each
channel sends one latch record for that sample, one channel per cycle in slot
order, so the eight records leave in cycles *t0(n)* + 9 to *t0(n)* + 16. A
record holds the state used for the sample, after its moves and with its new
mode. The fields of a channel that is not running for that sample are zero
except its channel number and index.

.. list-table::
   :header-rows: 1

   * - ``latch_data`` bits
     - Field
   * - [31:0]
     - *F* of *P'(n)*
   * - [43:32]
     - *C* of *P'(n)*
   * - [48:44]
     - *K* of *P'(n)*
   * - [63:49]
     - *N*\ [14:0] of *P'(n)*
   * - [111:64]
     - carrier phase bits [63:16] for sample *n*, 2^-16 cycle
   * - [143:112]
     - code rate in force for sample *n*
   * - [175:144]
     - carrier rate in force for sample *n*
   * - [183:176]
     - slew count after the moves of sample *n*
   * - [191:184]
     - jump count after the moves of sample *n*
   * - [192]
     - running
   * - [193]
     - GPS (*L* = 1,023)
   * - [255:194]
     - zero

A channel is running for sample *n* from its first sample *S0* up to, not
including, the boundary where it stops or the sample where a new START takes
effect.

Ports of dm_nco
---------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1
     - clock, synchronous reset
   * - ``sample_valid``, ``sample_i``, ``sample_q``, ``sample_index``,
       ``slot``
     - in
     - 1, 6, 6, 64, 3
     - sample bus
   * - ``latch_now``
     - in
     - 1
     - epoch sample marker
   * - ``cmd_valid``, ``cmd_channel``, ``cmd_op``, ``cmd_index``
     - in
     - 1, 5, 3, 64
     - command strobe, global channel, operation (1 START, 2 STOP, 3 SLEW,
       4 MODE), sample index of the write
   * - ``cmd_start_index``, ``cmd_code_phase``, ``cmd_carr_phase``
     - in
     - 64, 65, 32
     - START operands; code phase {*N*, *K*, *C*, *F*}
   * - ``cmd_code_rate``, ``cmd_carr_rate``, ``cmd_mode``
     - in
     - 32, 32, 64
     - START and MODE operands
   * - ``cmd_slew``
     - in
     - 64
     - SLEW operand, signed, 2^-32 chip
   * - ``upd_valid``, ``upd_channel``, ``upd_code_rate``,
       ``upd_carr_rate``, ``upd_jump``, ``upd_not_before``
     - in
     - 1, 5, 32, 32, 2, 64
     - loop update
   * - ``m_code_valid``, ``m_code_ready``, ``m_code_addr``
     - out, in, out
     - 1, 1, 14
     - code fetch request
   * - ``m_code_rvalid``, ``m_code_rdata``
     - in
     - 1, 32
     - code fetch response, in order
   * - ``ch_state``
     - out
     - 32
     - per channel *s*, bits 4 *s* to 4 *s* + 3: running, START pending or
       waiting, SLEW pending, MODE pending
   * - ``ch_late_count``
     - out
     - 64
     - per channel *s*, bits 8 *s* to 8 *s* + 7: late updates, wrapping,
       cleared by a START
   * - ``mode_applied_valid``, ``mode_applied_channel``
     - out
     - 1, 5
     - pulse per applied MODE
   * - ``start_late_valid``, ``start_late_channel``
     - out
     - 1, 5
     - pulse per refused START
   * - ``run_valid``, ``run_channel``, ``run_tag``
     - out
     - 1, 5, 4
     - pulse per accepted START or STOP, with its run tag
   * - ``trk_slot_tags``
     - in
     - 80
     - per channel *s*, bits 10 *s* to 10 *s* + 9: {occupied, tag} of the
       two ``dm_trk`` dump entries, entry 1 in the upper five bits
   * - ``ev_valid``, ``ev_channel``, ``ev_code``, ``ev_index``
     - out
     - 1, 5, 8, 64
     - engine events (0x14, 0x15, 0x16), at most one per cycle from a queue
       of eight; an event that finds the queue full is dropped
   * - ``latch_valid``, ``latch_channel``, ``latch_sample_index``,
       ``latch_data``
     - out
     - 1, 5, 64, 256
     - latch records
   * - ``nco_*``
     - out
     - 
     - to ``dm_corr`` (next table)

.. list-table::
   :header-rows: 1

   * - Signal to dm_corr
     - Width
     - Description
   * - ``nco_valid``
     - 1
     - the channel's turn carries a sample to integrate or a dump
   * - ``nco_channel``
     - 3
     - slot *s*
   * - ``nco_integrate``
     - 1
     - the sample is integrated
   * - ``nco_restart``
     - 1
     - the sample is the first of an integration
   * - ``nco_dump``
     - 1
     - the sums before this sample are dumped
   * - ``nco_i``, ``nco_q``
     - 6, 6
     - the sample
   * - ``nco_carr_index``
     - 6
     - wipe-off table index
   * - ``nco_levels``
     - 12
     - per tap (VE, E, P, L, VL, data P, lowest first) two bits: [0] level
       magnitude 4 (else 2), [1] negative
   * - ``nco_header``
     - 239
     - dump fields other than the sums, in the order of the dump port from
       ``dump_first_index`` to ``dump_run``, lowest last

Ports of dm_corr
----------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1
     - clock, synchronous reset
   * - ``nco_*``
     - in
     -
     - from ``dm_nco``
   * - ``dump_valid``
     - out
     - 1
     - dump strobe, no ready
   * - ``dump_channel``
     - out
     - 5
     - global channel 8 ``ENGINE`` + *s*
   * - ``dump_sums``
     - out
     - 384
     - VE I, VE Q, E I, E Q, P I, P Q, L I, L Q, VL I, VL Q, data P I,
       data P Q, 32 bits each, lowest first
   * - ``dump_first_index``
     - out
     - 64
     - first sample of the integration
   * - ``dump_length``
     - out
     - 18
     - samples
   * - ``dump_code_phase``
     - out
     - 44
     - *C* [43:32] and *F* [31:0] at the first sample
   * - ``dump_epoch``, ``dump_second``
     - out
     - 5, 16
     - *K* and *N* at the first sample
   * - ``dump_jumps``, ``dump_slews``
     - out
     - 8, 8
     - counts at the first sample
   * - ``dump_code_rate``, ``dump_carr_rate``
     - out
     - 32, 32
     - rates in force
   * - ``dump_flags``
     - out
     - 8
     - flags of the first sample
   * - ``dump_run``
     - out
     - 4
     - run tag

Checks
------

The checkers in ``dv/checkers/dm_engine_checker.sv``, bound by
``dm_engine_bind.sv``, assert:

.. list-table::
   :header-rows: 1

   * - Assertion
     - Property
   * - ``a_tap_filled``
     - every tap of a running channel reads a window entry that is assigned,
       filled and tagged with the tap's chip, the chip being computed from
       the replica phase and the spacings
   * - ``a_dump_running``, ``a_dump_first``, ``a_dump_length``
     - a dump is taken only from a running integration, its first index is
       the channel's previous boundary and its length the samples since then
   * - ``a_dump_cause``, ``a_crossing_dumps``, ``a_no_cap_skip``
     - a dump is taken exactly at a crossing (recomputed from the previous
       sample's phase and rate), at the length cap or at a stop
   * - ``a_swap_target``
     - a swap finds its swap set targeted at the slots and code length it
       installs, with the prompt's first wanted chip among the first three
       of the set
   * - ``a_slew_normalized``
     - a slew that is due at a full boundary is normalized
   * - ``a_command_window``
     - a command for the engine arrives in cycles *t0(c)* + 2 to
       *t0(c)* + 9 of its index *c*
   * - ``a_rate_limit``, ``a_chip_range``
     - a running channel's code rate is at most 2^27 and its chip is below
       *L*
   * - ``a_sum_bound``
     - every accumulator sum, taken before it is cut to 32 bits, stays within
       +/-2,080,367,424
   * - ``a_run_tag_free_entry``, ``a_run_tag_free_run``
     - an accepted START or STOP never takes the tag of an occupied
       ``dm_trk`` entry of its channel, nor the run tag of its channel while
       the channel runs
   * - ``a_run_tag_free_tail``, ``a_run_tag_free_start``
     - an accepted START or STOP never takes the run tag of its channel in
       the 32 cycles after ``ch_state`` last showed the channel running, nor
       the tag of a START that the channel holds pending or waiting for its
       *S0*
   * - ``a_fetch_hold``, ``a_fetch_address``, ``a_fetch_response``
     - a fetch request holds its address until accepted, addresses the
       13,824-word memory, and no response arrives without an outstanding
       request

The unit test in ``dv/unit/engine`` drives one engine (``dm_nco`` and
``dm_corr``) and compares every dump with its run tag, latch record, event,
``run_valid`` pulse and ``start_late_valid`` pulse with a sample-level C model
written from this document. The model keeps the code
phase as one integer modulo *M*, so it checks the engine's digit arithmetic
and slew normalization independently. The plusarg ``mode`` selects the
stimulus:

.. list-table::
   :header-rows: 1

   * - ``mode``
     - Stimulus
   * - ``random`` (default)
     - random samples, starts, stops, slews, mode changes and loop updates
       with jumps and late updates
   * - ``r2``
     - all eight channels cross into chip 0 of two different 1,023-chip codes
       in the same sample at the end of a full epoch, where a loop update's
       jump (``jump=1`` for +0.5 chip, ``jump=2`` for -0.5 chip) applies on
       every channel, with both very early and very late spacings at 0.5 chip;
       ``code=e1`` uses 4,092-chip codes started so that this sample is also
       the secondary-code wrap, and ``apply`` adds an ordinary MODE on every
       channel that is due at that sample, which is also a latch sample
   * - ``cluster``
     - START, STOP, MODE and SLEW commands on one channel, either written
       within four samples of each other with one on a boundary sample or
       due within four samples of each other with one due on it
   * - ``wrap``
     - backward slews of whole code periods across the secondary-code wrap
       (and the wrap of *N*) and fractional backward slews at the 4,092-chip
       and 1,023-chip wraps, each applied at the end of a full integration
   * - ``late_stop``
     - a STOP pending on a running channel whose boundary comes zero to
       three samples after a START's write, with a MODE, a slot-change MODE
       or a SLEW written after the START over an older SLEW or MODE, and
       ``ch_state`` compared with the model in every sample
   * - ``order``
     - commands in one sample and in the samples around a late STOP: a SLEW
       after a START that changes the code length, a MODE or SLEW that
       replaces a marked one, and a START that replaces a START waiting for
       its *S0*, with ``ch_state`` compared in every sample
   * - ``tags``
     - rounds on each channel in turn, with ``ch_state`` compared in every
       sample.
       With ``kind=entry`` the channel runs, stops and leaves its last dump
       in an entry, STOPs bring the issue count round to that dump's tag,
       and a late START, a STOP and a START whose tag is live only through
       the entry follow, and another channel takes that tag while the entry
       holds it. Then one command has the entry read in the cycle before its
       arrival (refused) and the next has it read two cycles before (taken).
       With ``kind=start`` a START with a far *S0* is followed by 15 STOPs
       before the first of them is due, a late START, and a START or STOP
       whose tag is live only through that START while it is pending or
       while it waits for *S0*. Once the STOPs have cancelled it, the same
       tag is taken.
       With ``kind=tail`` the run is stopped at a crossing with the issue
       count one short of its tag, and a START or STOP arrives 1 to 40
       cycles after the last cycle in which ``ch_state`` shows the channel
       running. It must be refused through 32 cycles and taken after. The
       stopping dump's entry is not yet shown, or is read two cycles before
       the arrival, except at 11 cycles, where it is shown and cannot yet be
       read.

In every mode ``trk_slot_tags`` comes from a stand-in of the ``dm_trk``
entries. It writes each dump into a free entry in the cycle after the dump,
frees an entry in the cycle of its read, reads at least 16 cycles apart and
shows the entry state one cycle late. The model decides each START and STOP
from the entry value of its arrival cycle, from its own state in the samples
around the command, and from the last cycle before the command's write in
which ``ch_state`` showed the channel running. The testbench passes that
cycle to the model, because the cycle of the change within a sample is not
specified, so the tail is timed from the port and not predicted. A command
fails the test when that cycle does not fit the model's samples, or when its
outcome depends on a run that begins in the command's own sample.

``fetch=slow`` replaces the code memory's random latency of 2 to 40 cycles by
the bound of the code windows: every fetch is answered 70 cycles after the
first request of its burst at the latest, with not-ready runs of up to 54
cycles.

Limits
------

The code rate must not exceed 2^27 (code windows). The commanded start phase
must have *C* < *L* and *K* < *S*. Code slots above 131 are not defined.
Nothing in the engine checks these, and the checker asserts the code-rate
limit for every running channel.

The engine needs a strobe every eight cycles with ``slot`` counting 0 to 7,
because a channel's state is written back only within its own turn. A
front-end realign that moves the strobe while channels run leaves their state
undefined, so firmware stops every channel before it realigns.
