Interference mitigation (dm_ifm)
================================

``dm_ifm`` sits between the DC removal of ``dm_fe`` and the sample bus. It
blanks pulses, removes up to two continuous-wave tones with adaptive notch
sections and restores the working level with a digital gain. It takes one
sample and gives one sample every eight cycles in every mode, and delays
every sample by exactly ``IFM_LATENCY`` = *L* = 1,032 samples, bypass
included. With every stage off, the bus carries the DC-removed samples of
``dm_fe`` unchanged, *L* samples later. ``interface.rst`` gives the two
timelines that follow from the delay.

The unit is made of ``dm_ifm`` (stage registers, source selection and bus),
``dm_ifm_cfg`` (settings apply and the copies of each stage),
``dm_ifm_blank`` (hot-sample detection, exclusion, running mean, overload and
blanking windows), ``dm_ifm_line`` (input register, delay line and
pre-window tap), two ``dm_ifm_notch`` sections, ``dm_ifm_gain``,
``dm_ifm_rec`` (front-end record fields) and ``dm_ifm_evt`` (event queue and
writer).

Conventions
-----------

Sample *n* is the capture sample with index *n*. ``dm_fe`` shows it on its
own bus with ``fe_sample_valid`` in cycle *t_c(n)*, so slot *s* of capture
sample *n* is cycle *t_c(n)* + *s*, and *t_c(n+1)* = *t_c(n)* + 8 while
samples flow. The step of sample *n* is the edge at the end of cycle *t_c(n)*
+ 7. Every stage register of the unit loads at steps, so a value that enters
stage *s* with sample *n* is held from cycle *t_c(n+s)* for eight cycles.
Stage 0 is ``dm_fe``'s bus. ``floor`` rounds toward minus infinity, ``x >>>
k`` is ``floor(x / 2^k)``, and sums are exact unless a width is given.

Stages and latency
------------------

Sample *n* moves one stage per step. The bus register is stage *L*, so the
unit shows sample *n* in cycle *t_c(n+L)*, the cycle in which ``dm_fe`` shows
sample *n* + *L*.

.. list-table::
   :header-rows: 1

   * - Stage
     - Held
     - Work done while the sample is held in the stage before
   * - 1
     - input register: *y(n)*, hot flag, overload flag, valid
     - power, hot decision, exclusion and running mean (stage 0)
   * - 2 to 1,025
     - delay line, 1,024 stages of the same 15 bits
     - none
   * - 1,026
     - blank register: *b(n)*, blanked flag
     - pre-window tap and blanking (sample in stage 1,025)
   * - 1,027, 1,028
     - section 1, output in stage 1,028
     - section 1 recursion and adaptation
   * - 1,029, 1,030
     - section 2, output in stage 1,030
     - section 2 recursion and adaptation
   * - 1,031
     - select register: source value *v(n)*
     - source selection (sample in stage 1,030)
   * - 1,032
     - bus register
     - gain, rounding, saturation and gain control (sample in stage 1,031)

``dm_ifm`` has the parameter ``LINE_STAGES``, 1,024 in the product, for the
formal proof. The latency is ``LINE_STAGES`` + 8 samples, and PRE is limited
to ``LINE_STAGES`` - 1.

The blanker output is delayed four stages and section 1's output two stages
beside the sections, so all three sources reach stage 1,030 together and the
latency does not depend on the source. A section has a latency of exactly
two samples (``DM_IFM_SEC_LATENCY``). The pre-window needs 1,023 stages of
line between the input register and the tap, and one more stage pads the
total to 1,032. The delay line is built of flops, and its valid bits clear on
a realign and a reset.

The bus register holds ``sample_valid``, ``sample_i``, ``sample_q``,
``slot`` and ``sample_index``. ``sample_valid`` is high in cycle *t_c(n+L)*
when sample *n* was valid at the input and no realign or reset came since.
``slot`` is 0 in that cycle and counts to 7 in the following cycles.
``sample_index`` is *n* from cycle *t_c(n+L)* for eight cycles. It is formed
from ``fe_sample_index`` - (*L* - 1) during capture sample *n* + *L* - 1, so
it follows the index that ``dm_fe`` gave the sample. Until the first valid
output after a reset or a realign, ``sample_valid``, ``slot`` and
``sample_index`` are 0, and ``sample_i`` and ``sample_q`` are 0.

Input stage and exclusion
-------------------------

For capture sample *n* with bus values *yi*, *yq* (integers -32 to 31, one
fractional bit):

   *p(n)* = *yi*\ ^2 + *yq*\ ^2 (0 to 2,048).

The sample is hot when the blanker is on and *p(n)* reaches the threshold:

   *hot(n)* = [BLANK_MODE(n) in {1, 2}] and [*p(n)* >= *T(n)*]

   *T(n)* = THRESHOLD(n) for BLANK_MODE 1

   *T(n)* = max(THRESHOLD(n), (*Mq(n)* x MULT(n)) >> 8) for BLANK_MODE 2,
   with *Mq(n)* = *M(n)* >> 12.

BLANK_MODE 0 and 3 are off. MULT has four fractional bits and *Mq* four, so
the relative threshold is MULT / 16 times the running mean in power units,
truncated. THRESHOLD also acts as a floor in mode 2, so a mean of 0 after
reset does not make every sample hot.

The overload flag *ovl(n)* is the overload state when sample *n* is decided
(Overload below), and the effective hot flag is

   *h(n)* = *hot(n)* and not *ovl(n)*.

Only *h* opens blanking windows. *h(n)* and *ovl(n)* travel with the sample
to the blank stage and the bus.

Exclusion. The exclusion of sample *n* is *X(n)* = [*e(n-1)* > 0], where the
post counter *e* runs over the input samples,

   *e(n)* = POST(n) when *h(n)* = 1, max(*e(n-1)* - 1, 0) otherwise,

with *e* = 0 before the first sample after a reset or a realign. So *X(n)* is
1 exactly when an earlier sample *j* has *h(j)* = 1 and *n* - *j* <= POST, a
window that was already open when *n* was taken. ``fe_exclude`` shows *X(n)*
in cycles *t_c(n)* - 3 to *t_c(n)* + 4 and is 0 after a reset or a realign
until the first sample's value. ``dm_fe`` samples it in cycle *t_c(n)* - 1,
the cycle in which it takes sample *n* into its AGC window. When it is 1,
the sample adds nothing to the AGC count and leaves the DC estimate as it
is, but it still fills its AGC window and can close it, so every window
spans exactly 2^*W* samples (``fe.rst``, AGC). A hot sample itself and its
pre-window are taken by ``dm_fe`` before the decision and stay counted.

Running mean. *M* is a 28-bit unsigned power with 16 fractional bits, 0 after
reset, kept across a realign. With *s* = MEAN_SHIFT(n) (0 to 15),

   *M(n+1)* = *M(n)* + ((*p(n)* x 2^16 - *M(n)*) >>> *s*) when *X(n)* = 0
   and *h(n)* = 0,

and *M(n+1)* = *M(n)* otherwise, in every BLANK_MODE. The mean therefore
leaves out the excluded samples and the hot samples that open windows.
During an overload no sample opens a window, so the mean takes every sample
once the windows opened before it have closed.

Blanking
--------

The blank stage works on sample *n* while it is held in stage 1,025. It reads
the tap *a(n)* = *h(n* + *P)*, the effective hot flag of the sample held in
stage 1,025 - *P*, where *P* = PRE(n) and *H* = POST(n) are the settings of
sample *n* (0 to 1,023 each). The tap is 0 when that stage holds no valid
sample. With the window counter *w*,

   *blanked(n)* = *a(n)* or [*w(n-1)* > 0]

   *w(n)* = *P* + *H* when *a(n)* = 1, max(*w(n-1)* - 1, 0) otherwise,

and *w* = 0 after a reset or a realign. The recursion also runs in the
periods after an alignment in which stage 1,025 is still empty, with the
settings copy of the blank stage, so a hot sample *j* < *P* loads *w* and
blanks from the first valid sample on. With fixed settings, a sample *j*
with *h(j)* = 1 blanks samples max(*j* - *P*, 0) to *j* + *H*, and
overlapping windows merge. A blanked sample leaves the stage as zero: *b(n)*
= 0 when *blanked(n)*, and *y(n)* otherwise. The flag travels with the sample
to the bus.

A change of PRE moves the tap. When an apply raises PRE from *P0* to *P1*,
the first sample *E* of the new set reads *h(E* + *P1)* while sample *E* - 1
read *h(E* - 1 + *P0)*, so the hot flags of samples *E* + *P0* to *E* +
*P1* - 1 are never read and open no window at the blank stage, although
``dm_fe`` may already have excluded the samples after them. Lowering PRE
reads some hot flags twice, which only merges windows. To blank every
pulse across such a change, firmware raises PRE while the blanker is off.

Overload
--------

The overload state is decided on the capture timeline from the AGC windows
of ``dm_fe``. Every input sample *k* gets the would-be-blanked flag

   *u(k)* = *hot(k)* or [*c(k-1)* > 0], *c(k)* = PRE(k) + POST(k) when
   *hot(k)* = 1, max(*c(k-1)* - 1, 0) otherwise,

the recursion of the blank stage run on the raw hot flags at the input. With
fixed settings and no overload, the count of *u* over a run of samples equals
the count of blanked samples *P* samples later, and it keeps counting while
blanking is stopped.

*B* counts *u(k)* over the samples from the one after the sample that closed
the previous AGC window (or the first sample after a reset or a realign) to
the sample *n* that closes this one, and ``fe_agc_window_event`` in cycle
*t_c(n)* marks it. Because excluded samples fill AGC windows, *B* is the
would-be-blanked count of exactly 2^*W* samples in both states (unless *W*
changed while the window was open). In cycle *t_c(n)* + 4, with *W* = min(max(
``fe_agc_window`` of cycle *t_c(n)*, 4), 20) and the input settings of sample
*n*:

* Not overloaded: overload starts when SET != 0 and *B* x 256 > SET x 2^*W*.
* Overloaded: the clear run *r* becomes *r* + 1 when *B* x 256 < CLEAR x 2^*W*
  and 0 otherwise, and overload ends when *r* reaches max(HOLD, 1) or SET = 0.
  *r* is 0 when overload starts and after it ends.

The new state holds from sample *n* + 1, so *ovl(n+1)* is the state after the
window that *n* closed. *B* restarts at 0 with sample *n* + 1. The overload
state, *r* and *B* are 0 after a reset and a realign.

Recommended blanker settings
----------------------------

One set of values serves the whole operating range. They are the reset
values of the registers, except BLANK_MODE, which is 0 after reset.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
     - Effect
   * - BLANK_MODE
     - 1
     - direct threshold
   * - THRESHOLD
     - 384
     - the threshold, 7.6 times the noise mean at the AGC target
   * - MULT
     - 120
     - not used in mode 1 (7.5 times the running mean in mode 2)
   * - MEAN_SHIFT
     - 12
     - mean over about 4,096 samples
   * - PRE, POST
     - 8, 16
     - 25 samples blanked around an isolated hot sample
   * - SET
     - 96
     - overload above 37.5 % of a window
   * - CLEAR
     - 80
     - below 31.25 % of a window counts toward the end of overload
   * - HOLD
     - 4
     - four windows below CLEAR end the overload

The direct threshold is recommended because the blanker comes before the
notch, so a relative threshold follows a tone's power. A +15 dB tone raises
the mean of *p* to about 100, and 7.5 times that lies above 512, the largest
*p* of a 4-bit sample, so in mode 2 no pulse sample under the tone is hot.

With the AGC at its target the noise spans about 2.5 input steps rms, so the
mean of *p* is about 50 and a clipped sample reaches at most 450. The hot set
is then *p* >= 394 in both modes, which needs one component at
the clip level and the other within one step of it. Noise reaches that in
about 1.4 x 10^-4 of the samples, so about 0.35 % of noise samples are
blanked. A sample of a pulse 20 dB over the noise is hot unless its phase is
within about 10 degrees of an axis, and PRE and POST bridge the samples of a
pulse that miss. The AGC holds the total level of a tone and the noise at
its target, so under a tone the noise is lower, the tone's own samples stay
far below 384, and a pulse still drives its samples to the clip level. A
tone that the AGC does not bring down to the target is hot in part of its
samples in mode 1, and the gaps spread the tone's power past the notch. A
tone that is hot in most samples fills more than SET of a window and goes
into overload after one window.

SET must stay above the largest would-be-blanked fraction of a pulse train
that is to be blanked. A 20 us pulse at 10 % duty is 1,125 samples, and with
PRE and POST it fills 1,149 of the 4,096 samples of a window (28 %), so it is
blanked with SET 96 and still lets overload end with CLEAR 80.

.. include:: ifm_notch.rst

Section interface
-----------------

Section 1 takes *x(n)* = *b(n)* x 2^8 (``DM_IFM_SEC_W`` = 16 bits, signed)
and the blanked flag of sample *n* while the sample is held in stage 1,026,
and section 2 takes section 1's filtered output while it is held in stage
1,028. A section shows its output for sample *n*, with its DETECT level,
frequency and power ratio after that sample, while the sample is held in
its output stage (1,028 or 1,030). Each section takes the notch settings of
the sample at its own input, so section 1 changes its settings at the step
at which the first sample of a new set enters stage 1,026 and section 2 at
the step at which that sample enters stage 1,028. A restart pulse on
``notch_restart`` is held until the next step, and the section restarts with
the sample that enters its own input stage (1,026 or 1,028) at that step. A realign clears the
sections' state at the edge that samples ``fe_realign``.

``dm_ifm`` connects each section by these ports. Inputs are held for the
eight cycles of a sample period, and outputs are registered and change only
at steps.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - 1
     - clock and synchronous reset
   * - ``clear``
     - in
     - 1
     - realign pulse, clears the section's state
   * - ``slot``, ``step``
     - in
     - 3, 1
     - slot of the capture timeline, and high in slot 7 of every period
       while samples flow, the cycle that ends with a step
   * - ``in_valid``, ``in_i``, ``in_q``, ``in_blank``
     - in
     - 1, 16, 16, 1
     - input sample of the period, from the stage before the section
   * - ``cfg``
     - in
     - ``DM_IFM_NOTCH_CFG_W``
     - the notch settings of the input sample
   * - ``restart``
     - in
     - 1
     - high in the cycle of the step with which the section restarts
   * - ``out_valid``, ``out_i``, ``out_q``, ``out_blank``
     - out
     - 1, 16, 16, 1
     - filtered output of the sample taken two periods before
   * - ``detect``, ``freq``, ``ratio``
     - out
     - 1, 16, 16
     - DETECT, frequency and power ratio after that sample

Source selection
----------------

With *d1(n)* and *d2(n)* the DETECT levels that sections 1 and 2 give with
sample *n* (section 1's delayed with its output), the source of sample *n*
is

.. list-table::
   :header-rows: 1

   * - NOTCH_MODE
     - Source *src(n)*
   * - 0
     - 0, the blanker output
   * - 1
     - 1, section 1
   * - 2
     - 2, section 2
   * - 3 (automatic)
     - 2 when *d2(n)* = 1, 1 when *d1(n)* = 1 and *d2(n)* = 0, 0 otherwise

Automatic mode puts section 2's output on the bus whenever section 2
detects, whatever section 1 does, so both sections are in line and a tone
that only section 2 detects is never shown un-notched. Section 1 alone is
selected when only it detects. Section *k* is inserted for
sample *n*, *ins_k(n)* = 1, when *src(n)* >= *k*. *v(n)* is *x(n)* for
source 0 and the section's filtered output otherwise, 16 bits signed with
``DM_IFM_SEC_FRAC`` = 8 more fractional bits than the bus. NOTCH_MODE is
taken from the settings of sample *n*.

Digital gain
------------

The gain *G(n)* is 12 bits unsigned with eight fractional bits, so 256 is
unity. The bus value of each component is

   *z* = min(max((*v* x *G(n)* + 2^15) >>> 16, -32), 31),

rounded half up and saturated to the 6-bit bus range. A blanked sample has
*v* = 0 and gives 0. A sample saturates when either component is limited,
and saturated samples are counted. With every stage off, *v* = *y* x 2^8 and
*G* = 256, so *z* = *y* exactly.

.. list-table::
   :header-rows: 1

   * - GAIN_MODE
     - *G(n)*
   * - 0, 3
     - 256
   * - 1
     - GAIN_MANUAL(n)
   * - 2 (automatic)
     - *Ga(n)*

Automatic gain steps *Ga* by the threshold-count rule of the front-end AGC
over the unit's own output. The window counts only samples that are not
blanked, and *W* = min(max(GAIN_WINDOW, 4), 20).

* A sample that is not blanked contributes [\|*z_i*\| >= *GT*] + [\|*z_q*\|
  >= *GT*], with *GT* = GAIN_THRESHOLD and \|-32\| = 32.
* With *s* the samples already in the window, a sample that is not blanked
  closes it when *s* >= 2^*W* - 1. The closed window's count *N* is the sum
  including that sample, and the next window starts empty.
* The step is +1 when *N* < TARGET - HYST and -1 when *N* > TARGET + HYST,
  compared as exact signed integers (TARGET + HYST can reach 2^23 - 2), and
  0 otherwise. With *q* = max(*Ga* >> 4, 1), a step of +1 gives min(*Ga* +
  *q*, 4,095) and -1 gives max(*Ga* - *q*, 1), about 0.5 dB each.

In automatic mode the step of the window that sample *n* closes is used from
sample *n* + 1. In the other modes *Ga(n+1)* = *G(n)*, so automatic mode
starts from the gain in use. *Ga* is 256 after reset and is kept across a
realign, and the window restarts empty on a realign. The settings used are
those of sample *n*.

Correlator bound. The accumulator bound of ``engine.rst`` assumes a bus value
of at most 32 in magnitude. Every value that the gain gives is in -32 to 31,
so \|yi\| and \|yq\| are still at most 1,984, a product at most 7,936, and a
sum of 262,143 samples at most 2,080,366,848 < 2^31. The bound holds in
every mode.

Settings
--------

The settings form one set (``IFM_CFG_W`` bits, ``dm_ifm_defs.vh``), held as
pending by ``dm_regs`` and taken by the unit as a whole. Each stage uses the
copy that came with its sample, so every bus sample was made with one
setting.

Apply rule. In slot 7 of capture sample *n* - 1 (cycle *t_c(n)* - 1) the
pending set is taken when ``cfg_pending_valid`` is high, no earlier set is
in flight, and ``epoch_armed`` is low or ``epoch_index`` of slot 6 equals
*n*. Sample *n* is then the first sample made with it at every stage, and
``cfg_taken`` is high in cycle *t_c(n)*. The set is in flight from cycle
*t_c(n)* up to and including the cycle that ends with the step at which
sample *n* enters the bus register. While no sample has been seen since a
reset or a realign (``fe_sample_valid`` not yet high), a pending set is taken
in any cycle in which ``cfg_pending_valid`` is high and applies to every
stage at once, with ``cfg_taken`` in the next cycle. No set is taken in a
cycle in which ``cfg_taken`` is high, and ``dm_regs`` lowers
``cfg_pending_valid`` in the cycle after ``cfg_taken``. A realign completes a
set in flight at once. A realign in cycle *t_c(n)* - 1 completes the set
taken in that cycle, so every stage then holds the new set.

``epoch_index`` and ``epoch_armed`` are on the bus timeline, and the input
runs *L* samples ahead of the bus, so slot 7 of capture sample *E* - 1 is
slot 7 of bus sample *E* - *L* - 1. A set whose ``cfg_pending_valid`` is high
in that cycle reaches epoch *E*: its first bus sample is the epoch sample
*E*. Later sets wait for the next epoch. ``dm_time`` shows the next epoch's
index from the decision of the epoch before, so an epoch whose input sample
has passed when ``epoch_armed`` rises (the first epoch of a start less than
*L* + 1 samples ahead) is not an apply point. Because epochs are at least
562,500 samples apart, a set is never in flight at an epoch's apply point
unless it was taken at once just before the start.

Where the settings are used:

.. list-table::
   :header-rows: 1

   * - Stage
     - Settings
   * - input (sample in stage 0)
     - BLANK_MODE, THRESHOLD, MULT, MEAN_SHIFT, PRE, POST, SET, CLEAR,
       HOLD
   * - blank (sample in stage 1,025)
     - PRE, POST
   * - section 1 (sample in stage 1,026)
     - the notch settings
   * - section 2 (sample in stage 1,028)
     - the notch settings
   * - select (sample in stage 1,030)
     - NOTCH_MODE
   * - gain (sample in stage 1,031)
     - GAIN_MODE, GAIN_MANUAL, GAIN_THRESHOLD, GAIN_WINDOW, TARGET, HYST
   * - bus (sample in stage 1,032)
     - RECORD, EVENTS

After reset every copy holds the reset values of the registers, so the bus
carries the DC-removed samples with unity gain and no record or event is
written.

Front-end record
----------------

The unit counts over the bus samples. A sample is counted at the step that
replaces it on the bus, so in the cycles in which sample *E* is shown the
counts hold the samples before it. In the first cycle of a run of cycles
with ``latch_epoch`` high, ``rec_flags`` and ``rec_words`` take the flags of
the sample shown and the counts, and the counts restart at 0, so the sample
shown starts the next interval. While ``epoch_armed`` is low the counts are
held at 0 from the edge that ends the first such cycle, so a start that comes
while epochs run makes its epoch 0 count from the sample after the start's
write. ``latch_epoch`` also comes for an epoch that ``dm_time`` drops,
so the counts restart there as well, and the record of that interval is
lost with the epoch. The next measurement or front-end record carries
EPOCH_DROPPED (``time.rst``), which tells firmware that one interval's
counts are missing. Every count saturates at its field's largest value. Transitions
compare each bus sample with the one before it, and the first sample after a
reset or a realign compares with 0. ``rec_words`` [64 *w* - 65 : 64 *w* -
128] is word *w*, so word 2 is bits 63 to 0 and word 7 bits 383 to 320.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 2
     - [5:0]
     - ``fe_agc_gain`` in the latch cycle
   * - 2
     - [29:8]
     - ``fe_agc_count`` in the latch cycle
   * - 2
     - [37:32], [45:40]
     - ``fe_dc_i``, ``fe_dc_q`` in the latch cycle
   * - 2
     - [55:48], [63:56]
     - overload starts and ends (*ovl* rising, falling)
   * - 3
     - [31:0]
     - blanked samples
   * - 3
     - [63:32]
     - blanking windows (a blanked sample after one that is not)
   * - 4, 5
     - [15:0]
     - section 1, 2 frequency with the latched sample, signed, 2^-16 of the
       sample rate
   * - 4, 5
     - [31:16]
     - section 1, 2 power ratio with the latched sample (``ifm_notch.rst``)
   * - 4, 5
     - [47:32], [63:48]
     - section 1, 2 detections and clears (*d* rising, falling)
   * - 6
     - [31:0], [63:32]
     - samples with section 1 inserted, with section 2 inserted
   * - 7
     - [11:0]
     - gain *G* of the latched sample
   * - 7
     - [63:32]
     - saturated samples

Bits not listed are 0. The front-end fields are capture-timeline values, *L*
samples newer than the latched bus sample. ``rec_flags`` is {*src* [1:0],
*ins_2*, *d2*, *ins_1*, *d1*, *ovl*} of the latched sample, and
``dm_time`` places it in word 0 (``interface.rst``).

Events
------

When a bus sample shows a transition against the bus sample before it, the
unit raises an event of that kind. There are six kinds, numbered *k* = 0 to
5: tone detected and cleared by section 1 (0x50, 0x51, channel 1), the same
for section 2 (0x50, 0x51, channel 2), and overload started and ended (0x52,
0x53, channel 0). Kind *k* is handled in slot *k* + 1 of the sample's bus
period, so one sample's events are queued in that order, one per cycle.

When EVENTS is 0 for that sample, the transition is neither queued nor
counted as left out, and it changes neither the sent flag nor the lost
count. When EVENTS is 1, the event is left out by the limit in that cycle if
the kind's sent flag is set, and is otherwise queued if the queue holds
fewer than four records. A queued event sets the sent flag while
``epoch_armed`` is high. The sent flags clear in the first cycle of a run of
``latch_epoch`` (a flag set in that same cycle stays set) and are held clear
while ``epoch_armed`` is low, from the edge that ends the first such cycle,
so a set flag still leaves an event out in that cycle. Without epochs there
is no limit. A
transition left out by the limit is counted for its kind, and the count goes
into the kind's next record and restarts at 0 when that record is queued.
Every transition is counted in the front-end record whatever happens to its
event.

A record that finds the queue full is lost. It does not set the sent flag,
the lost count (16 bits, saturating, from reset) rises by one, and LOST is
set in the next record queued. ``irq_event`` is high in the cycle after each
record is queued, and ``dm_regs`` sets IRQ_STATUS bit 21 (IFM) from it.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - [3:0], [9], [23:16], [31:24]
     - 4, LOST, code, channel (0, 1 or 2), other bits 0
   * - 1
     - [63:0]
     - bus sample index of the sample with the new state
   * - 2
     - [15:0], [31:16]
     - tone events: the section's frequency and power ratio with that
       sample; overload events: 0
   * - 3
     - [15:0]
     - transitions of this kind left out by the limit since the previous
       record of this kind, saturating at 65,535
   * - 4 to 6
     - all
     - 0
   * - 7
     - [15:0]
     - lost count when the record was queued

Beat *w* carries word *w*. A record leaves the queue at the start of the
cycle in which its beat 7 is shown. Beat 0 is shown in the cycle after the
queue holds a record and no beat is shown or the shown beat is accepted, and
each further beat in the cycle after the one before is accepted.
``m_evt_last`` is high with beat 7, and ``m_evt_valid`` and ``m_evt_data``
hold until the beat is accepted.

Status
------

``status`` carries live levels for the registers (``IFM_STATUS_*`` fields
in ``dm_ifm_defs.vh``): the flags and source of the sample on the bus, the
input overload state, the gain of that sample, the frequencies and power
ratios of the sections' latest outputs, the active RECORD and EVENTS bits,
a flag that a set is in flight, blanked and saturated samples since reset
(32 bits, saturating, kept across a realign) and the lost event count.

Realign and reset
-----------------

The edge that samples ``fe_realign`` high clears the valid bits and hot flags
of the delay line and stage registers, the bus (``sample_valid``, ``slot``,
``sample_index``), ``fe_exclude``, the counters *e*, *w*, *c*, *B* and *r*,
the overload state and the notch sections' state, and completes a set in
flight. The running mean, *Ga*, the interval counts, the event queue and its
sent flags are kept.

``rst_n`` is synchronous and clears all of the above as well as the mean,
*Ga* (to 256), the counts, the queue, the lost count and the settings copies
(to the registers' reset values). Data registers of the delay line are not
reset, since a cleared valid bit makes them unused.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``fe_sample_valid``, ``fe_sample_i``, ``fe_sample_q``,
       ``fe_sample_index``, ``fe_slot``
     - in
     - 1, 6, 6, 64, 3
     - ``dm_fe``'s sample bus on the capture timeline (``fe.rst``)
   * - ``fe_realign``
     - in
     - 1
     - the realign pulse that ``dm_fe`` also takes; it clears the blanker
       windows, the delay line and the notch state
   * - ``fe_exclude``
     - out
     - 1
     - level that ``dm_fe`` samples with each sample; high leaves the sample
       out of the AGC count and the DC update
   * - ``fe_agc_window_event``, ``fe_agc_window``
     - in
     - 1, 5
     - AGC window closed (pulse) and the window setting, for overload
   * - ``fe_agc_gain``, ``fe_agc_count``, ``fe_dc_i``, ``fe_dc_q``
     - in
     - 6, 22, 6, 6
     - front-end state for the front-end record
   * - ``cfg_pending``, ``cfg_pending_valid``
     - in
     - ``IFM_CFG_W``, 1
     - the pending mitigation settings held by ``dm_regs`` and their valid
       level
   * - ``cfg_taken``
     - out
     - 1
     - pulse: the pending settings became active
   * - ``epoch_index``, ``epoch_armed``
     - in
     - 64, 1
     - the next measurement epoch's sample index from ``dm_time`` and
       whether epochs run
   * - ``notch_restart``
     - in
     - 2
     - pulse per section: restart its adaptation
   * - ``sample_valid``, ``sample_i``, ``sample_q``, ``sample_index``,
       ``slot``
     - out
     - 1, 6, 6, 64, 3
     - the sample bus on the bus timeline, same format as ``dm_fe``'s
   * - ``latch_epoch``
     - in
     - 1
     - pulse from ``dm_time`` in the epoch sample on the bus timeline
   * - ``rec_flags``, ``rec_words``
     - out
     - 7, 384
     - header flags {source [1:0], section 2 INSERT, section 2 DETECT,
       section 1 INSERT, section 1 DETECT, OVERLOAD} and words 2 to 7 of the
       front-end record, latched at ``latch_epoch``
   * - ``m_evt_valid``, ``m_evt_ready``, ``m_evt_data``, ``m_evt_last``
     - out, in, out, out
     - 1, 1, 64, 1
     - one-unit event records, eight beats each
   * - ``irq_event``
     - out
     - 1
     - pulse per event record queued
   * - ``status``
     - out
     - ``IFM_STATUS_W``
     - live state for the registers

Verification
------------

``dv/checkers/dm_ifm_checker.sv``, bound by ``dm_ifm_bind.sv``, asserts that
every input sample after the first *L* since an alignment is matched by a bus
sample in the same cycle with the input's index less *L*, that no bus sample
comes otherwise, that a blanked bus sample is 0, that ``fe_exclude`` changes
only in slot 5, that ``cfg_taken`` follows a pending set and lasts one cycle,
that every stage copy of the settings equals ``cfg_in`` while no set is in
flight, and that the event port holds each beat until it is taken, ends each record
on beat 7 and never queues more than four records. For each notch section it
asserts that a start is followed by seven cycles without one and finds the
CORDIC's pair count at 0, that a restart comes only with a step, that the
outputs change only in the cycle after a step, a ``clear`` or a reset, that a
blanked output is 0, that both coefficient components lie within +/-32,767,
that neither power average exceeds 2^31, that the clear count is 0 while
DETECT is low, that the warm-up count only steps by one or returns to 0, and
that DETECT never rises before the warm-up count has reached 2^(AVG+2).
These section rules are checked in simulation only. Its cover points reach
every blanker, notch and gain mode, every bus source, detection and clear of
each section, the end of each section's warm-up, overload start and end, a
settings apply and one that waits for a set in flight, a realign in the
cycle of a take at a step, both restarts, a realign, a latch and a lost
event.
``dv/formal/ifm`` proves the latency and blanked rules at
``LINE_STAGES`` = 4 (``formal.rst``).
