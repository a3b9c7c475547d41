Notch sections
--------------

A section ``dm_ifm_notch`` is a complex notch with one zero and one pole,

   *H(z)* = (1 - *q* *z*\ ^-1) / (1 - *r* *q* *z*\ ^-1), *r* = 1 - 2^-*k*,

where the zero *q* = e^(j 2 pi *f*) lies on the unit circle and the pole lies
on the same angle at radius *r*. The filter is written in the form

   *y(n)* = *x(n)* - *p(n)*, *p(n)* = *q* *w(n-1)*,
   *w(n)* = *x(n)* - *r* *y(n)*,

so it takes one complex multiply per sample, and *p(n)* is its prediction of
the tone in *x(n)*. Only the angle *f* adapts, so the zero never leaves the
unit circle and the pole radius stays *r* whatever the adaptation does. The
angle is a 32-bit phase Theta in 2^-32 cycle per sample. A CORDIC in rotation
mode turns it into the coefficient *q*, and its top 16 bits are the reported
frequency, so no angle has to be measured.

Every section runs two such filters on the same input and with the same
zero. The output filter (pole shift POLE) is narrow and gives the section's
output. The acquisition filter (pole shift POLE_ACQ) is wide and is never
seen outside the section. The angle follows an LMS step that lowers the
output power of one of them: the acquisition filter while no tone is
detected, because its wide notch draws the zero to a tone from anywhere in
the band, and the output filter once a tone is detected, because its narrow
notch is held only by the tone under it and not by a second tone elsewhere.
The gradient is that of the filter's output power with the recursion left
out, and the step is divided by a power of two taken from the input power
estimate, so no divider is needed. Each filter has its own step size.

The section keeps running averages of its input power and of the
acquisition filter's output power. Their ratio, taken as a difference of
base-2 logarithms, drives the DETECT level. The acquisition filter removes a
tone as soon as the zero is near it, so DETECT rises before the narrow notch
has settled on the tone. After a reset, a ``clear`` or a restart the averages
start from 0, and DETECT cannot rise until they have taken a warm-up of
2^(AVG+2) unblanked samples.

Conventions
~~~~~~~~~~~

The conventions of this document apply. In addition, sat\ *w*\ (*a*)
clamps *a* to -2^(*w*-1) .. 2^(*w*-1) - 1, and

   rnd(*a*) = sat16((*a* + 2^14) >>> 15)

rounds a product sum of Q1.15 coefficients to the sample format. A complex
value is written by its I and Q components (*xi*, *xq* for *x*), and every
operation on a complex value applies to both components with the same rule. Section samples are 16
bits signed with ``DM_IFM_SEC_FRAC`` = 8 fractional bits more than the bus.

Settings
~~~~~~~~

Both sections use the same settings, IFM_NOTCH_A in ``cfg`` [31:0] and
IFM_NOTCH_B in ``cfg`` [63:32].

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Meaning
   * - IFM_NOTCH_A
     - [3:0]
     - POLE
     - *k*, pole radius *r* = 1 - 2^-*k* of the output filter (0 gives a pole
       at the origin, 15 is taken as 14)
   * - IFM_NOTCH_A
     - [7:4]
     - AVG
     - *a*, the power averages take 2^-*a* of each new sample
   * - IFM_NOTCH_A
     - [12:8]
     - STEP_ACQ
     - *m* while DETECT is low
   * - IFM_NOTCH_A
     - [15:13]
     - POLE_ACQ
     - *k_b*, pole radius 1 - 2^-*k_b* of the acquisition filter
   * - IFM_NOTCH_A
     - [20:16]
     - STEP_TRK
     - *m* while DETECT is high
   * - IFM_NOTCH_A
     - [31:24]
     - HOLD
     - clear hold in units of 1,024 samples
   * - IFM_NOTCH_B
     - [15:0]
     - SET
     - detection threshold, signed, ratio format
   * - IFM_NOTCH_B
     - [31:16]
     - CLEAR
     - clear threshold, signed, ratio format

Other bits are ignored. A section uses the settings that came with each
sample for every step of that sample, including the steps that are done
while the next sample is held at its input.

State
~~~~~

.. list-table::
   :header-rows: 1

   * - State
     - Width
     - Format
   * - Theta, angle of the zero
     - 32
     - unsigned, 2^-32 cycle per sample, wraps
   * - *q*, coefficient
     - 2 x 16
     - signed Q1.15
   * - *wa*, *wb*, recursion states of the output and acquisition filters
     - 2 x 16 each
     - signed, sample format
   * - *Pin*, *Pout*, power averages
     - 32 each
     - unsigned, square of the sample format
   * - rho, power ratio
     - 14
     - signed, 2^-8 of a factor of two
   * - *D*, DETECT
     - 1
     -
   * - *c*, clear count
     - 18
     - unsigned
   * - *u*, warm-up count
     - 18
     - unsigned, saturates at 2^17

After a reset, a ``clear`` or a restart every state is 0, except *q*, which is
(32,767, 0), the coefficient of angle 0.

Sample arithmetic
~~~~~~~~~~~~~~~~~

For sample *n* with input *x(n)* and blanked flag *b(n)*, the steps run in
this order.

1. Coefficient: *q(n)* = C(Theta(*n*-3)), the coefficient of the angle after
   the adaptation of three samples before (see Coefficient below). Theta of a
   sample before the first one after a reset, ``clear`` or restart is 0.

2. Predictions, from the state left by sample *n*-1, with *q(n)* = (*qi*,
   *qq*), for *w* = *wa* and *w* = *wb*:

      P(*w*) = (rnd(*qi* *wi* - *qq* *wq*), rnd(*qi* *wq* + *qq* *wi*))

   *pa* = P(*wa(n-1)*) and *pb* = P(*wb(n-1)*). Every product is exact (32
   bits) and every sum of two products exact (33 bits).

3. Outputs and effective inputs, for each filter (*p*, *y*, *e*) =
   (*pa*, *ya*, *ea*) and (*pb*, *yb*, *eb*):

      *y* = sat16(*x* - *p*), *e* = *x* when *b(n)* = 0

      *y* = 0, *e* = *p* when *b(n)* = 1

   A blanked sample is replaced by each filter's own prediction, so the
   recursion carries the tone across the gap, and it leaves as zero. The
   section's output is *ya*.

4. Recursion states: *wa(n)* = sat16(*ea* - *ya* + (*ya* >>> *k*)) and
   *wb(n)* = sat16(*eb* - *yb* + (*yb* >>> *k_b*)).

The remaining steps are skipped on a blanked sample, which leaves *Pin*,
*Pout*, rho, *D*, *c* and *u* as they are and sets Delta(*n*) = 0. *D0* is the
DETECT level before the sample, the value that sample *n*-1 left.

5. Powers: *sx* = *xi*\ ^2 + *xq*\ ^2 and *sy* = *ybi*\ ^2 + *ybq*\ ^2 (32
   bits unsigned), then

      *Pin* = *Pin* + ((*sx* - *Pin*) >>> *a*)

      *Pout* = *Pout* + ((*sy* - *Pout*) >>> *a*)

   with the differences exact. Neither average exceeds 2^31.

6. Ratio: rho(*n*) = lambda(*Pin*) - lambda(*Pout*), with the new averages
   and the logarithm of Logarithm below.

7. Detection, with *H* = HOLD x 1,024 and *U* = 2^(*a*\ +2):

   * *D* = 0: when rho >= SET and *u* >= *U*, *D* becomes 1 and *c* = 0.
   * *D* = 1 and rho < CLEAR: when *c* >= *H*, *D* becomes 0 and *c* = 0,
     and otherwise *c* = *c* + 1.
   * *D* = 1 and rho >= CLEAR: *c* = 0.

   Then *u* = min(*u* + 1, 2^17), on every unblanked sample whatever *D*.

   *u* is the number of unblanked samples since the start before sample
   *n*, so the first *U* unblanked samples after a reset, a ``clear`` or a
   restart cannot raise DETECT (the warm-up), and *U* follows the *a* of each
   sample. DETECT therefore rises on the first sample after the warm-up whose
   ratio reaches SET, and falls on the (*H* + 1)th consecutive unblanked
   sample whose ratio is below CLEAR. When an apply lowers HOLD during such a
   run to an *H* that *c* has already reached, DETECT falls on the next
   unblanked sample below CLEAR, so *c* never exceeds 261,120 (HOLD = 255).
   Blanked samples neither count nor break the run. SET and CLEAR are
   compared as 16-bit signed numbers with rho sign-extended.

8. Adaptation, with (*y*, *p*) = (*ya*, *pa*) and *m* = STEP_TRK when *D0* =
   1, and (*y*, *p*) = (*yb*, *pb*) and *m* = STEP_ACQ when *D0* = 0:

      *g* = *yq* *pi* - *yi* *pq* (33 bits, exact)

      *s* = (lambda(*Pin*) >>> 8) + *m*

      Delta(*n*) = min(max((*g* x 2^30) >>> *s*, -2^24), 2^24 - 1)

   *g* is minus the imaginary part of conj(*y*) *p*, so Theta moves the zero
   toward the tone. lambda(*Pin*) >>> 8 is the position of the leading one of
   *Pin*, the power-of-two estimate, taken after step 5. The clamp limits a
   step to 2^-8 cycle per sample.

9. Angle: Theta(*n*) = (Theta(*n*-1) + Delta(*n*)) mod 2^32.

The update of sample *n* first changes the filters at sample *n* + 3, two
samples later than a plain LMS (a delayed LMS). The delay lets the CORDIC of
the next coefficient run while the current one is in use, and it changes the
loop gain by a negligible amount at the recommended steps.

Logarithm
~~~~~~~~~

For a 32-bit unsigned *P* > 0 with its leading one at bit *E*, lambda(*P*) =
256 *E* + *F*, where *F* is the eight bits below the leading one,

   *F* = floor(*P* x 2^(31-*E*) / 2^23) mod 256,

with zeros below bit 0 when *E* < 8. lambda(0) = 0. lambda is 13 bits
unsigned and lies below 256 log2(*P*) by less than 0.09 x 256.
One unit of rho is 10 log10(2) / 256, about 0.0118 dB.

Coefficient
~~~~~~~~~~~

C(Theta) is a 16-iteration CORDIC with 20-bit vectors and a 24-bit angle
*z* in 2^-24 cycle. With *t* = Theta [31:8] as a signed 24-bit number and
*X0* = 159,188, the start is

.. list-table::
   :header-rows: 1

   * - Theta [31:30]
     - (*x*, *y*)
     - *z*
   * - 0 or 3
     - (*X0*, 0)
     - *t*
   * - 1
     - (0, *X0*)
     - *t* - 2^22
   * - 2
     - (0, -*X0*)
     - *t* + 2^22

and iteration *i* = 0 to 15 is, with *d* = 1 when *z* >= 0 and -1 otherwise,

   *x'* = *x* - *d* (*y* >>> *i*), *y'* = *y* + *d* (*x* >>> *i*), *z'* =
   *z* - *d* *A*\ [*i*]

*A*\ [*i*] = round(2^24 atan(2^-*i*) / (2 pi)):

============ ======= ======= ====== ====== ====== ===== ===== =====
*i*          0       1       2      3      4      5     6     7
*A*\ [*i*]   2097152 1238021 654136 332050 166669 83416 41718 20860
*i*          8       9       10     11     12     13    14    15
*A*\ [*i*]   10430   5215    2608   1304   652    326   163   81
============ ======= ======= ====== ====== ====== ===== ===== =====

The coefficient is *q* = (min(max((*x* + 4) >>> 3, -32,767), 32,767), the
same for *y*). *X0* is 2^18 divided by the CORDIC gain of 16 iterations
(159,187.7), rounded, which gives a coefficient of magnitude 1.
On a grid of 2^15 angles, \|*q*\| is within 5 x 10^-5 of 1 and the angle of
*q* within 1.3 x 10^-5 cycle of Theta. Because \|*q*\| can exceed 1 by that
much, POLE values of 15 are taken as 14, which keeps the pole inside the unit
circle. The depth of the notch is set by how close *q* comes to the tone. At
six test angles across the band, some Theta close to each gives a null of at
least 44 dB at POLE = 8.

Outputs and timing
~~~~~~~~~~~~~~~~~~

Cycle 0 of sample *n* is the slot-0 cycle of the period in which ``in_valid``
is high with the sample at the input. The section uses two 16 x 16
multipliers and one CORDIC that runs two iterations per cycle. A multiplier
takes its operands from registers that are loaded in the cycle before, forms
two 16 x 8 partial products in its first cycle and adds them in its second,
so a product listed in cycle *k* is ready in cycle *k* + 2. A sum of two
products is formed with the rounding constant in the cycle that the products
are ready, and it is rounded and saturated in the next.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Multipliers
     - Other work
   * - 0
     -
     - CORDIC iterations 0, 1 for *q(n+1)*, from the seed picked in cycle -1
   * - 1
     - *qi wbi*, *qq wbq*
     - CORDIC iterations 2 to 15 in cycles 1 to 7
   * - 2
     - *qi wbq*, *qq wbi*
     -
   * - 3
     - *qi wai*, *qq waq*
     - sum for *pbi*
   * - 4
     - *qi waq*, *qq wai*
     - *pbi*, *ybi*, *ebi*
   * - 5
     - *xi xi*, *xq xq*
     - *pbq*, *ybq*, *ebq*, *wbi*
   * - 6
     - *ybi ybi*, *ybq ybq*
     - *pai*, *yai*, *eai*, *wbq*
   * - 7
     -
     - *paq*, *yaq*, *eaq*, *wai*, *sx*
   * - 8
     - *yq pi*, *yi pq*
     - *waq*, *sy*, *Pin* difference, *q(n+1)* loaded
   * - 9, 10
     -
     - *Pin* shift, *Pin*, *Pout* difference, *Pout* shift, *g*
   * - 11, 12
     -
     - lambda(*Pin*), *Pout*, lambda(*Pout*), *U*
   * - 13, 14
     -
     - rho, *u* >= *U*, detection, *u*, Delta shift and clamp
   * - 15
     -
     - Theta

The operands of *ybq ybq* are taken from the adder of *ybq* in cycle 5, and
those of *yq* and *pq* of the output filter from the adders of *yaq* and
*paq* in cycle 7, in the cycles that write them. The acquisition filter's
recursion closes from *wb(n-1)* in cycles 5 and 6 of sample *n* - 1 to its
use in cycles 1 and 2 of sample *n*, and the output filter's from cycles 7
and 8 to cycles 3 and 4. A sample is in cycles 8 to 15 while the next one is
in cycles 0 to 7, so every register of the later cycles is written once per
sample. *D0* is read in cycles 7 and 8, after the detection of sample *n* - 1
in its cycle 14 and before the sample's own. ``in_valid`` rises at most once
in eight cycles. A longer gap changes nothing in the results.

The CORDIC runs in every period, with its seed picked and its iteration
count taken from ``slot`` in the cycle before, so ``slot`` must count 0 to 7
without a gap while ``in_valid`` can be high. Only the run that starts with a
sample reaches a coefficient.

The outputs are registered at the step that ends cycle 15 and are held for
the period that follows, the period in which the sample is in the output
stage, so a section delays a sample by exactly two periods
(``DM_IFM_SEC_LATENCY``).

.. list-table::
   :header-rows: 1

   * - Port
     - Value with sample *n*
   * - ``out_valid``
     - ``in_valid`` of sample *n*
   * - ``out_i``, ``out_q``
     - *ya(n)*, 0 on a blanked sample
   * - ``out_blank``
     - *b(n)*
   * - ``detect``
     - *D* after sample *n*
   * - ``freq``
     - Theta(*n*) [31:16], signed, 2^-16 cycle per sample (a fraction of the
       sample rate)
   * - ``ratio``
     - rho after sample *n*, sign-extended to 16 bits (input power over the
       acquisition filter's output power)

A period without a valid input gives a period with ``out_valid`` low, and the
other outputs keep their values.

Restart and clear
~~~~~~~~~~~~~~~~~

``restart`` is high in the cycle of a step. At that step every state of the
section takes its value after reset, and the sample that enters at the step
(or the next valid one) is the first of the new adaptation. The sample
before it has already left the filter but not yet been adapted on, so its
adaptation is dropped. It leaves with its own *ya* and ``out_blank``, but
with ``detect``, ``freq`` and ``ratio`` of the cleared state (0, 0, 0). A
restart never drops or delays a sample.

``clear`` (a realign) acts at the edge that samples it as a reset does. It
clears the state, the samples in flight and the outputs, so no sample that
entered before it comes out.

Recommended settings
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Value
     - Effect
   * - POLE
     - 8
     - output notch 70 kHz wide at 3 dB at 56.25 Msps
   * - AVG
     - 10
     - power averages over about 1,024 samples, and a warm-up of 4,096
   * - STEP_ACQ
     - 7
     - the zero reaches a tone anywhere in +/-25 MHz well within 1 ms at
       J/N 0 dB
   * - POLE_ACQ
     - 3
     - acquisition notch about 2.2 MHz wide
   * - STEP_TRK
     - 15
     - low jitter of the zero once a tone is detected
   * - HOLD
     - 55
     - DETECT falls about 1 ms after the tone ends
   * - SET
     - 80
     - 0.94 dB
   * - CLEAR
     - 40
     - 0.47 dB

These give IFM_NOTCH_A = 0x370F67A8 and IFM_NOTCH_B = 0x00280050, the reset
values of the registers. The width
at POLE = 8 costs little of a GNSS signal when a section is inserted with no
tone present, and a larger POLE narrows the notch further at the cost of a
longer settling after the zero arrives. STEP_TRK sets the jitter of the zero
on a tone and the rate that it can follow, so it trades suppression at low
J/N against tracking of a drifting tone. White noise gains 2 / (1 + *r*)
through a filter, 0.28 dB through the acquisition filter at POLE_ACQ = 3, so
rho sits near -0.28 dB with no tone. A tone at J/N 0 dB that is removed gives
rho near 2.7 dB. Two tones at J/N 0 dB each give section 1 an input power
of 3 *N*, of which the acquisition filter removes one tone, so rho is
about 10 log10(3 / 2) - 0.28 = 1.5 dB at most there, less the part of the
other tone that the wide notch also takes. SET lies between the noise level
and that value, and CLEAR between the noise level and SET, with about 1 dB
and 0.5 dB of margin above the noise.

Warm-up
~~~~~~~

*Pin* and *Pout* start from 0 after a reset, a ``clear`` or a restart. Over
the first twenty or so samples the ratio of two short averages can exceed
1.5 dB on noise alone, well above SET, and no single SET both avoids that
and detects two tones at J/N 0 dB. DETECT is therefore held low for the
first 2^(*a*\ +2) unblanked samples, after which the start of each average
has decayed to e^-4 of its weight. The count leaves out blanked samples
because they do not update the averages, so a burst of blanking cannot end
the warm-up early. At AVG = 10 the warm-up is 4,096 samples, about 73 us at
56.25 Msps, and a tone that is present from the start can be detected from
its end. Only the rise of DETECT is held. The filters, the averages, rho and
the adaptation keep their rules, and differ from a section without the
warm-up only through DETECT, which picks the filter and step that adapt.
