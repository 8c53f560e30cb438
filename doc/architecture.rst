Allostasis-RDC architecture
===========================

Allostasis-RDC detects two adjacent, mutually asynchronous tracks jointly from two readers. One clock of
575 MHz runs the whole block. Every unit moves two reader samples, two trellis steps or two LLRs per track
per cycle. Track 1 is the timing master: the ADCs sample at its bit rate, and the clock synthesizer outside
the block is steered by the Mueller-Muller timing error that als_eq drives out. Track 2 is resampled inside
the block by an interpolating timing loop. Both tracks are joined into one stream of trellis steps and
detected by a 16-state max-log-MAP pass.

.. code-block:: text

   adc r1,r2 --> als_eq intake --+--> F11,F21 (2 lanes) -----------------> y1 ----+
                                 |                                               |
                                 +--> als_itr Farrow (1..3 lanes) --> F12,F22 --> y2 --+
                   te word <-- als_eq        ^ tau, slips                        |     |
                                             +--- loop <-- ted <---------------- | ----+
   known bits --> als_frm: decisions, framing, step former, step fifo, alignment fifos
                     | steps (2/cycle)
                     v
                 als_det pass 1 --> als_nnp (y - n) --> als_det pass 2 --> als_out --> axis t1, t2
   apb4 --> als_csr: registers, banks, capture (configures every unit)

The steps leave pass 1 with their LLRs, pick up their samples from the first alignment FIFO, and enter
the perceptron noise predictor (als_nnp). It estimates the noise in both samples of every step from the
samples and LLRs of five neighbouring steps and passes the step on with the estimate subtracted. A second
instance of the detector pass (pass 2) detects the cleaned steps, and als_out takes its LLRs.

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - job
   * - als_eq
     - reader intake, saturation counts, matched delay, the four 12-tap FIRs, LMS, track-1 timing error
   * - als_itr
     - cubic Farrow interpolation of both readers at track-2 instants, the second-order loop, phase bins
       and slips
   * - als_frm
     - early decisions, preamble and sync detection, step forming, step FIFO, padding, known data,
       LMS errors, alignment FIFOs
   * - als_det
     - one max-log-MAP pass with two window engines, instantiated as pass 1 and pass 2
   * - als_nnp
     - the perceptron noise predictor, its input window and the samples of its steps on their way to
       pass 2
   * - als_out
     - LLR scaling, per-track unpacking and packing, fixed latency, output buffers and overflow rule
   * - als_csr
     - APB4 slave, registers, coefficient banks, bank swap, capture SRAM

Numbers and rounding
--------------------

All arithmetic is two's complement. ``x >>> n`` is an arithmetic shift right, which rounds toward minus
infinity. ``satN(x)`` clamps ``x`` to the range of an N-bit signed number. Bits are mapped to amplitudes
as 1 to +1 and 0 to -1; the amplitude of bit ``a`` is written ``A``.

A read is the interval in which ``read_gate_i`` is high. Reader samples taken while the read gate is low,
or while ``adc_valid_i`` is low, are replaced by zero at the intake. Cycles are counted at the ADC port:
sample ``k`` of a read (``k = 0`` first) is the lane ``k mod 2`` sample of intake cycle ``c0 + k div 2``,
where ``c0`` is the first cycle of the read.

Signal model and trellis
------------------------

Track-1 bit ``a[k]`` is centred on ADC sample ``k`` and is the timing loop's track-1 bit ``k``. Track-2
bit ``b[j]`` is centred on the instant ``t[j]`` in units of the track-1 bit period, and is the bit of the
track-2 sample ``j`` that the loop emits in the read (numbered from 0 in emission order). A step pairs
``b[j]`` with ``a[k]``, and the relative phase of the pair is ``tau = k - t[j]``, so ``b[j]`` lies ``tau``
before its partner.

The held main taps 5 and 6 delay both tracks by five samples in the equalizer. The aligned samples are
therefore

.. code-block:: text

   v1[k] = y1[k + 5]        v2[j] = y2[j + 5]

where ``y1`` and ``y2`` are the FIR outputs numbered from 0 in each read as in the equalizer section, and
``y1[n] = 0`` for ``n < 0``. The aligned samples follow the 2-D target of the active bank: own-track taps
``g0, g1`` (track 1) and ``f0, f1`` (track 2), and cross taps ``c0, c1`` (track 2 into v1) and ``d0, d1``
(track 1 into v2). A bit at offset ``x`` from a sample contributes the linear interpolation of its cross
target placed at offsets 0 and 1, and nothing outside ``(-1, 2)``.

The sample of a track-2 bit needs the current and two previous track-1 bits, but the sample of track-1 bit
``k`` needs the track-2 bit after its partner. The step that adds ``a[k]`` and ``b[j]`` therefore uses
``v1[k-1]`` together with ``v2[j]``. The state holds ``a[k-1], a[k-2], b[j-1], b[j-2]``, encoded as
``s = {a[k-1], a[k-2], b[j-1], b[j-2]}`` (bit 3 first). With the weight ``t`` in 1/32 steps, the expected
values of a branch are, scaled by 32:

.. code-block:: text

   E1 = 32 g0 A[k-1] + 32 g1 A[k-2] + t c0 B[j] + ((32-t) c0 + t c1) B[j-1] + (32-t) c1 B[j-2]
   E2 = 32 f0 B[j]   + 32 f1 B[j-1] + (32-t) d0 A[k] + (t d0 + (32-t) d1) A[k-1] + t d1 A[k-2]

A normal step uses ``t = 2 bin + 1``, the centre of its phase bin. A slip step snaps the phase to the
bin edge that puts the other track's newest state bit exactly on the sample, so it needs no bit outside the
state. A track-2 slip step adds ``b[j]`` alone and uses only ``v2[j]``. A track-1 slip step adds ``a[k]``
alone and uses only ``v1[k-1]``. With ``S3..S0`` the amplitudes of the state bits:

.. code-block:: text

   track-2 slip:  E2 = 32 f0 B[j] + 32 f1 S1 + 32 d0 S3 + 32 d1 S2
   track-1 slip:  E1 = 32 g0 S3 + 32 g1 S2 + 32 c0 S1 + 32 c1 S0

Snapping costs at most 1/8 bit of cross-track phase on one step in about 2,000.

Step pairing
~~~~~~~~~~~~

Every step takes its kind and bin from the loop decision of its own track-1 bit, and its track-2 samples
in emission order. Let ``N`` be the number of track-1 bits of a read (two per intake cycle), ``K[k]`` and
``bin[k]`` the kind and bin that the loop decides for bit ``k = 0..N-1``, and ``E(k)`` the number of
track-2 samples the loop emits for bits 0 to ``k - 1``. A normal decision emits one sample, a track-2 slip
two (the slip sample, then the partner) and a track-1 slip none. Bits before the read are taken as normal
with bin 8, the bin of the loop's starting phase, so ``K[k]`` is normal, ``bin[k] = 8`` and ``E(k) = k``
for ``k < 0``.

The steps of a read are those of bits ``k = -5`` to ``N - 6`` in order of ``k``, followed by at most one
tail step and the closing step. With ``e = E(k) + 5``:

.. code-block:: text

   K[k] normal:        normal step   y1 = v1[k-1] = y1[k+4]   y2 = v2[E(k)] = y2[e]        bin[k]
   K[k] track-2 slip:  slip2 step                             y2 = v2[E(k)] = y2[e]        bin 0
                       normal step   y1 = v1[k-1] = y1[k+4]   y2 = v2[E(k)+1] = y2[e+1]    bin[k]
   K[k] track-1 slip:  slip1 step    y1 = v1[k-1] = y1[k+4]   y2 = 0                       bin 0

The first step of a read (``k = -5``) therefore carries ``y1[-1] = 0``. The track-2 samples are taken in
order from a queue: every normal and every slip2 step takes the next one, a slip1 step none, and the queue
starts each read empty, so step by step it hands out ``y2[0], y2[1]`` and so on. The framing flags and known
bit of a step's track-2 bit are those of the decision from the sample it takes. Sample ``y2[e]`` exists
once the loop has handled bit ``k + 5``, or bit ``k + 6`` where a track-1 slip lies between.

A read has ``T = E(N)`` track-2 samples, and the steps of bits up to ``N - 6`` take ``U = E(N - 5) + 5``
of them. Because slips are at least 64 bits apart, ``T - U`` is -1, 0 or 1, and the end of the read is
formed as follows:

.. list-table::
   :header-rows: 1

   * - case
     - steps after those of bit ``N - 6``
   * - ``T = U``
     - the closing step
   * - ``T = U + 1`` (a track-2 slip among bits ``N - 5`` to ``N - 1``)
     - a tail slip2 step with ``y2[T - 1]``, then the closing step
   * - ``T = U - 1`` (a track-1 slip among bits ``N - 5`` to ``N - 1``, so ``K[N-6]`` is normal)
     - the closing step, and the step of bit ``N - 6`` itself is formed as a slip1 step with
       ``y1[N - 2]``, because its sample ``y2[T]`` does not exist

The closing step is a track-1 slip step with ``y1[N - 1] = v1[N - 6]``. It adds a bit that is not
delivered (its flags are zero), so the last bit ``a[N - 6]`` is decided on its own sample. The framing of
both tracks sees exactly the decisions from ``y1[0..N-1]`` and ``y2[0..T-1]``, so every decided bit lies
in exactly one step. Track-1 bits ``N - 5`` to ``N - 1``, whose samples would follow the read, are never
decided. A read that the step FIFO overruns ends, for its steps, with the overrunning cycle: ``N`` and
``T`` then count only the bits and samples of intake cycles up to and including that cycle.

Branch metric
~~~~~~~~~~~~~

Each expected value is rounded to the sample scale and the squared error is scaled and saturated:

.. code-block:: text

   e1 = (E1 + 16) >>> 5          d1 = y1 - e1
   e2 = (E2 + 16) >>> 5          d2 = y2 - e2
   normal step:  bm = min(511, (d1*d1 + d2*d2) >>> BM_SHIFT)
   slip2 step:   bm = min(511, (d2*d2) >>> BM_SHIFT)
   slip1 step:   bm = min(511, (d1*d1) >>> BM_SHIFT)
   padding step: bm = 0 on every branch (normal shape)

``BM_SHIFT`` is a field of the DET register. A smaller metric is a better path.

Recursions and LLR
~~~~~~~~~~~~~~~~~~

A normal step takes state ``s`` with new bits ``(a, b)`` to ``{a, s[3], b, s[1]}``. A track-2 slip takes
``s`` to ``{s[3], s[2], b, s[1]}`` and a track-1 slip takes it to ``{a, s[3], s[1], s[0]}``. Forward
metrics are ``alpha'(s') = min over branches (alpha(s) + bm)`` and backward metrics
``beta(s) = min over branches (beta'(s') + bm)``, both modulo 2^12. Metrics are compared by the sign of
their difference modulo 2^12, which is exact while the spread stays below 2^11. With 9-bit branch metrics
and any state reachable from any other in at most three steps (slips are far apart), the spread is at most
1533.

For the LLR, each metric is taken relative to state 0 of its own vector (``(alpha(s) - alpha(0)) mod
2^12`` read as a signed 12-bit number), and the sums ``alpha_rel(s) + bm + beta_rel(s')`` are formed in
14 bits. For each new bit, ``L = M0 - M1``, where ``Mv`` is the smallest sum over the branches whose bit
is ``v``. A positive ``L`` favours 1, and the hard decision is 1 exactly when ``L > 0``. A slip step gives
an LLR for the advancing track only.

Windows
~~~~~~~

Steps of a read are numbered from 0 and grouped into 64-step windows. Window ``w`` covers steps ``64w`` to
``64w + 63``. Its forward recursion starts from all-zero metrics at step 0 for ``w = 0``, and otherwise from
the result of a forward warm-up over steps ``64w - 32`` to ``64w - 1``. Its backward recursion starts from
the result of a backward warm-up over steps ``64w + 95`` down to ``64w + 64``. The LLRs of step ``n`` use
``alpha`` before the step, its branch metrics and ``beta`` after it.

The warm-ups start from metrics that favour the state of the early decisions. Each step carries the early
decisions of the bits it adds as ED1 and ED2 (1 for +1, 0 for -1). ED1 of the step of track-1 bit
``a[k]`` is ``A^[k+5]``, the decision on ``y1[k+5]``, which the step of bit ``k + 1`` or the closing step
uses as its y1 sample. ED2 is the decision ``B^`` on the track-2 sample that the step takes. These are the
decisions whose framing flags the step carries. ED1 of a track-2 slip step, ED2 of a track-1 slip step,
ED1 of the closing step (its bit is never decided) and both bits of a padding step are 0. Each pass forms
the early-decision state ``D(n)`` before step ``n`` from these bits with the transitions of the trellis, a
padding step counting as a normal step, and with ``D(0) = 0`` at every read start. The warm-ups then start
from

.. code-block:: text

   forward warm-up of window w > 0, before step 64w - 32:  alpha(s) = WARM_PEN * popcount(s xor D(64w - 32))
   backward warm-up of window w, after step 64w + 95:       beta(s)  = WARM_PEN * popcount(s xor D(64w + 96))

``WARM_PEN`` is a field of the DET register, and 0 gives all-zero start metrics. ``D(64w + 96)`` is the
state after step ``64w + 95``, which in a read's last window is its last padding step. Near half a bit of
relative phase a track-2 1010 run hardly shows in the samples, so a window alone cannot tell it from 0101.
The one-tap slicers keep alternating through such a stretch, and the start metrics hand their parity to the
window. With 1010 on both tracks the rounding of the Farrow and of y2 leaves an alternation of one step in
y2 there that favours the inverse pattern, and the window then rests on its start metrics. The inverse
pattern's state starts in effect 3 ``WARM_PEN`` above the state of the early decisions, because its oldest
track-2 bit reaches the first forward warm-up step only through the small cross tap. ``WARM_PEN`` therefore
resets to 63, the top of its field, and at 48 such windows came out inverted. The backward warm-up of a
read's last window runs over padding and gives no start metric, so that window, and the one before it when
the last holds fewer than 32 real steps, rest on the forward warm-up alone (design review P2, P3). The start
spread is at most 252, so after one or two steps the spread is at most 1274 and from the third step on at
most 1533, as above, for every register value. The double-precision twin starts its warm-ups in the same
way, with a penalty of ``WARM_PEN * 2^BM_SHIFT`` per differing state bit in squared samples at the
fixed-point sample scale.

After the last real step of a read, als_frm adds padding steps until the read holds ``64 W + 32`` steps,
where ``W`` is the number of windows holding real steps. Every step, padding included, leaves the pass
exactly once and in order. Padding steps inside a window leave with the LLRs of a normal step with zero
branch metrics. The last 32 steps, which only serve as look-ahead, leave with zero LLRs.

Window schedule
~~~~~~~~~~~~~~~

Two engines take alternate windows. Each has a forward unit, a backward unit and an acquisition unit that
runs the forward warm-up of its window and then the backward warm-up over the start of the next. At full
arrival window ``w`` arrives in cycles ``32w`` to ``32w + 32``, and its LLRs leave in order from cycle
``32w + 174``.

.. list-table::
   :header-rows: 1

   * - engine work for window w
     - start
     - end
   * - window arrives
     - 32w
     - 32w + 32
   * - forward warm-up
     - 32w + 16
     - 32w + 48
   * - forward unit
     - 32w + 48
     - 32w + 112
   * - backward warm-up
     - 32w + 48
     - 32w + 80
   * - backward unit, LLRs in reverse
     - 32w + 110
     - 32w + 174
   * - LLRs leave in order
     - 32w + 174
     - 32w + 206

The backward unit starts as the forward unit issues the last word of the window, two cycles before the
forward unit ends. The forward metric of the window's last step is written to the store in the cycle in
which the LLR stage needs it, so it is taken from the forward unit's metric register instead. The drain
starts in the cycle that forms the LLR of the window's first step, the last one of the backward unit,
and that LLR bypasses the reorder buffer. The figures of
the table are those of the units. The step-buffer read, the six branch-metric stages, the LLR stages, the
parity alignment of the two engines and the output register add 12 cycles to them. At full arrival a
step therefore leaves the pass 186 or 187 cycles after it enters, as the start rule below gives.

The forward unit of window ``w + 2`` writes the forward-metric store while the backward unit of window
``w`` reads it, and the backward unit of window ``w + 2`` writes the reorder buffer while window ``w``
drains from it. Their address direction therefore alternates from window to window, and a read
always precedes the write to the same address. Step records live in one circular buffer per pass, two
steps per word and 352 steps deep, replicated three times so that each 1R1W copy serves two readers on
alternate cycles. Engine 0 starts its units on even cycles and engine 1 on odd cycles, and each copy
serves the same unit type of both engines. An engine starts a window only when the window and its
look-ahead have arrived, so arrival gaps delay the output and lose nothing. Every step's record also
enters a record queue, because the six step-buffer readers are fully busy and the look-ahead steps of the
last window have no LLR path.

Each pass follows ``D(n)`` over its arriving steps and keeps the state after position 31 of every 64-step
block of a read. The value of block ``w - 1`` goes with the descriptor of window ``w`` when the window
arrives, and that of block ``w + 1`` is written into it with step ``64w + 95``, before its backward
warm-up can start. The step buffers hold the records without the early decisions. The acquisition unit
loads the start metrics of a warm-up in place of zero, so the schedule and the ACS loop are the same for
every ``WARM_PEN``.

Start rule
~~~~~~~~~~

Cycles in this section are numbered as the intake cycles, from 0 in the first cycle after reset. A step
arrives at pass 1 in its issue cycle, and at pass 2 ``ALS_NNP_LAT`` cycles after step ``k + 2`` of its
read leaves pass 1, or 22 cycles after it leaves pass 1 itself when the read has no step ``k + 2``.
Windows go to the two engines in turn, across reads. Engine 0 starts its units only on even cycles and
engine 1 only on odd cycles. Each unit of a window starts in the first cycle of its engine's parity in
which every condition of its row holds. Both warm-ups take 32 cycles and both units 64.

.. list-table::
   :header-rows: 1

   * - unit
     - earliest start
   * - forward warm-up (not in a read's first window)
     - one cycle after the window's first step arrives, and the end of the engine's previous backward
       warm-up
   * - backward warm-up
     - one cycle after step 96 of the window (the last of its look-ahead) arrives, the end of the forward
       warm-up or, in a read's first window, of the engine's previous backward warm-up, and one cycle
       after the backward unit of the engine's previous window starts
   * - forward unit
     - one cycle after step 64 of the window arrives, the end of the forward warm-up, the end of the
       engine's previous forward unit, and the start of the engine's previous backward unit
   * - backward unit
     - 62 cycles after the forward unit starts, the end of the backward warm-up and of the engine's
       previous backward unit, and 31 cycles (engine 0) or 33 cycles (engine 1) after the backward unit of
       the previous window starts, 16 cycles more when that window was a read's last

With ``U`` the start of its backward unit, steps ``2p`` and ``2p + 1`` of the window leave the pass in
cycle ``U + 76 + p`` on engine 0 and ``U + 75 + p`` on engine 1. The 32 look-ahead steps of a read's last
window continue the count after it with ``p`` from 32 to 47. At full arrival from an even cycle a step
leaves pass 1 186 cycles after it arrives, and from an odd cycle 187. Every window of either engine
leaves from an even cycle, so pass 2, 22 cycles behind pass 1, always takes 186.

The ACS loop holds one 12-bit add and a one-hot select. Decisions come from metric differences added to
precomputed branch-metric differences in carry-save form, in parallel with the sums.

Equalizer (als_eq)
------------------

The intake registers both readers' samples, replaces absent ones by zero, and counts saturated samples
(-64 or +63) per reader. FIR coefficients are 10-bit signed with the binary point after bit 7, taken as the
top ten bits of an 18-bit LMS accumulator. With ``x1, x2`` the raw samples and ``r1', r2'`` the
interpolated ones:

.. code-block:: text

   y1[k] = sat8((sum_i c11[i] x1[k-i] + sum_i c21[i] x2[k-i] + 64) >>> 7)
   y2[j] = sat8((sum_i c12[i] r1'[j-i] + sum_i c22[i] r2'[j-i] + 128) >>> 8)

for ``i = 0..11``. Both sample histories are cleared at the start of each read. The coefficients in use for
intake cycle ``c`` are those of the bank that cycle's samples carry.

LMS
~~~

LMS runs when ``LMS_EN`` is set, on intake cycles ``c`` with ``(c - c0) mod 4 = 0`` and ``c - c0 >= 16``.
With ``n = 2 (c - c0) + 1``, it uses the normal step of track-1 bit ``m = n - 5``, the lane-1 bit of the
cycle in the step pairing of the signal model. That step's samples are ``y1[n - 1]`` and ``y2[j]``, and
``y2[j]`` decides its track-2 bit ``b[i]``, ``i = j - 5``. LMS runs only where ``K[m]`` is not a track-1
slip and the loop decided normal for bits ``m + 1`` to ``m + 5``, so that ``y2[j]`` is the last track-2
sample of cycle ``c``. Both bits of the step must be data bits, and in known-data mode the known bits of
``a[m-2..m]`` and ``b[i-2..i]`` must be valid. als_frm forms the errors from these bits (early decisions,
or known bits in known-data mode) with the branch-metric expected value of the step's bin ``bin[m]``:
``e1 = sat9(y1[n-1] - e1x)`` and ``e2 = sat9(y2[j] - e2x)``, where ``e1x`` and ``e2x`` are the rounded
expected values. Every coefficient of the step's bank is then updated:

.. code-block:: text

   acc[f][i] = sat18(acc[f][i] - ((e * x + r) >>> MU))

with ``e = e1`` and ``x = x1[n-1-i]`` or ``x2[n-1-i]`` for F11 and F21, and ``e = e2`` with
``x = r1'[j-i]`` or ``r2'[j-i]`` for F12 and F22, and ``r = 2^(MU-1)`` (zero for ``MU = 0``). The
rounding term keeps the taps from drifting upward. Taps 5 and 6 of F11 and of F22 are never adapted. They
fix the equalizer delay, so that LMS and the timing loops cannot drift against each other. The update
takes effect for intake cycle ``c + 16`` and later. The error of intake cycle ``c`` takes LMS_EN and LMS_KD
as set by CTRL writes that complete up to cycle ``c + 15``, so errors formed before LMS_EN is cleared are
still applied.

Track-1 timing error
~~~~~~~~~~~~~~~~~~~~

.. code-block:: text

   S[k]  = g0 A^[k] + g1 A^[k-1]
   te[c] = sat10((sum over k in cycle c of (y1[k-1] S[k] - y1[k] S[k-1]) + 16) >>> 5)

where ``A^`` are the early decisions of track 1, with ``A^[-1] = A^[-2] = -1`` and ``y1[-1] = 0`` at the
start of a read. The decisions are shaped by the track's own target because with bare signs the detector
has a mean of ``-g1`` per sample. A positive word means the samples are late. The word of intake cycle
``c`` is on ``te_data_o`` in cycle ``c + 18``, and ``te_valid_o`` is high for exactly the cycles of a read
at that delay.

Timing loop (als_itr)
---------------------

The loop keeps ``tau`` in units of 2^-24 bit, a frequency integrator ``I`` and a guard count ``G``. At
the first cycle of a read ``tau = 1/2``, ``I = 0`` and ``G = 0``. In cycle ``c`` the word ``w = I + P`` is
fixed, and each track-1 bit ``k`` of the cycle, lane 0 first, is handled as follows:

.. code-block:: text

   if G > 0:         emit the partner of a[k] at k - tau;     bin = clamp(floor(16 tau), 0, 15)
                     tau = clamp(tau + w, -3/8, 11/8 - 2^-24);  G = G - 1
   elif tau >= 9/8:  emit a track-2 slip sample at k - tau;  tau = tau - 1 + w
                     emit the partner of a[k] at k - tau;     bin = clamp(floor(16 tau), 0, 15)
                     tau = tau + w;  G = 63
   elif tau < -1/8:  track-1 slip for a[k], no sample;        tau = tau + 1;  G = 63
   else:             emit the partner of a[k] at k - tau;     bin = clamp(floor(16 tau), 0, 15)
                     tau = tau + w

Between ``-1/8`` and 0 and between 1 and ``9/8`` the bin is clamped, which is the wrap hysteresis. A cycle
therefore emits one, two or three track-2 samples, in time order. A sample at ``p = k - tau`` uses
``m = floor(p)`` and ``mu = floor(64 (p - m))``, and the cubic Farrow interpolator gives, for each reader:

.. code-block:: text

   d3 = -x[m-1] + 3 x[m] - 3 x[m+1] + x[m+2]
   d2 = 3 x[m-1] - 6 x[m] + 3 x[m+1]
   d1 = -2 x[m-1] - 3 x[m] + 6 x[m+1] - x[m+2]
   h3 = (d3 mu) >>> 6
   h2 = ((h3 + d2) mu) >>> 6
   h1 = ((h2 + d1) mu) >>> 6
   r' = sat8(2 x[m] + ((171 h1 + 256) >>> 9))

so ``r'`` carries one fraction bit. The timing error of cycle ``c`` is formed from the sum ``M`` over its
emitted samples of ``z[j-1] D[j] - z[j] D[j-1]``. For acquisition,
``z[j] = sat8((p0 r2'[j] + p1 r2'[j-1] + p2 r2'[j-2] + 64) >>> 7)`` with the pre-equalizer taps of
the loop register, ``D[j] = +1`` when ``z[j] >= 0`` and otherwise -1, and the error is ``sat11(M)``. For
tracking ``z[j] = y2[j] - x2[j]``, the sample less its estimated cross-track part (section Framing and
steps), ``D[j] = f0 B^[j] + f1 B^[j-1]`` from the early decisions of track 2, and the error is
``sat11((M + 16) >>> 5)``. The shaped decisions remove the bias of ``-f1`` per sample that bare signs give,
and removing ``x2`` keeps the track-1 pattern in ``y2`` from acting as pattern noise on the loop.
The acquisition error keeps sign decisions, because the preamble is a 2T pattern. Shaped decisions (``S``
and ``D``) are formed once, with the target of the bank their sample carries. The tracking gain is
proportional to ``f0^2 + f1^2``. The default gains assume about 1,700, and other targets need TRK_KP and
TRK_KI scaled to match. Each source keeps its own history of ``z`` and decisions over the whole read,
starting from zero samples and decisions of -1.

Both errors are formed for every cycle of a read. Each cycle is either an acquisition cycle or a tracking
cycle, as given below under acquisition intervals. The acquisition error of an acquisition cycle ``c`` is
applied in cycle ``c + 10`` and the tracking error of a tracking cycle ``c`` in cycle ``c + 16``, each with
the gain set of its mode, and the other error of the cycle is discarded:

.. code-block:: text

   P(m)     = ea(m) << ACQ_KP + et(m) << TRK_KP
   I(m + 1) = clamp(I(m) + F(m) + et(m) << KT(m), -I_MAX, I_MAX)                     I_MAX = 2^23 - 256
   w(m)     = clamp((I(m) >>> 8) + P(m), -W_MAX, W_MAX)                              W_MAX = 2^22 - 1
   F(m)     = ea(m) << (ACQ_KI + 8)   in an interval that acquires the frequency
              0                       in an interval with the frequency hold (kick cycles below)
   KT(m)    = TRK_KI + 8   while the gear count is below GEAR_LEN (fast gear)
              TRK_KI2      otherwise (slow gear)

``P`` and ``w`` are in units of 2^-24 bit per bit, as ``tau`` is. ``I`` carries eight more fraction bits
(units of 2^-32 bit per bit), so that a tracking gain can move it by less than one unit of ``w`` per unit of
error, and ``w`` takes ``I >>> 8``, rounded toward minus infinity. Figures of ``I`` in this manual are given
as ``I / 256``, in units of 2^-24 bit per bit. The fast gear gives the integral gain that TRK_KI gave before
the fraction bits were added.

The gear count is cleared at the first cycle of a read and in every cycle in which an acquisition error of
an interval without the frequency hold falls due, whether the tone hold applies it or not. A tracking
error applied while the count is below GEAR_LEN takes the fast gear and adds one to the count, and later
tracking errors take the slow gear. So the first GEAR_LEN tracking errors after a read start or after an
interval that acquires the frequency pull the loop in, and the data field is tracked with the slower
integral gain, which averages the noise of the tracking error over more bits. With ACQ_LEN of 10 or more
the count restarts exactly at the end of such an interval, because no tracking error is applied from ``e``
to ``e + 15``. In an interval shorter than 10 cycles the tracking errors of cycles before its start fall
due in cycles ``e`` to ``s + 9``. They are applied in the gear of the count as it stands and counted, and
the acquisition errors from ``s + 10`` on clear the count again. An interval with the frequency hold leaves
the count alone, so a loop in the slow gear stays there. The loop takes every value of TRK_KI2 and
GEAR_LEN on its inputs, although the register holds TRK_KI2 within its stable range (interface manual,
section Register map). The integral term reaches 2^41 in magnitude at TRK_KI2 = 31 and is
saturated to 26 bits before the sum, which does not change the clamped result, because a term of 2^25 or
more carries ``I`` past the opposite limit from anywhere in its range.

An error is applied only within the read that produced it. ``ea(m)`` and ``et(m)`` are zero in a cycle
that applies no error of their kind. T2_LOCK follows the lock rule of the interface manual. Its count is
updated in each cycle that applies a tracking error. The loop word is clamped just below 1/4 bit per bit,
for every error and gain, in acquisition and in tracking, so a bit outside a guard moves ``tau`` less than
1/4 bit past the hysteresis band.

``I`` is held within I_MAX, just below 2^-9 bit per bit, which is about four times the offset range of
plus or minus 5x10^-4 (8,389 units). I_MAX is a multiple of 256, so ``I >>> 8`` stays within plus or minus
32,767. ``I`` stores its own sum, not the clamped word. The limit keeps the
integrator within the pull-in range of the error detectors. With hard-clipped reader samples both detectors
lose most of their slope, and an integrator that could reach 1/32 bit per bit was walked there during
acquisition and never came back.

The default ACQ_KI of 4 keeps a long first pull-in out of the integrator. A read that starts almost half a
bit from the channel's phase is pulled that far in its first interval, and with ACQ_KI 5 most of the pull
went into the integrator. On ``lock_pos`` seed 55 (+5x10^-4, 8,389 units) it stood at -11,456 units at
preamble bit 80, and tracking then walked the phase 0.13 bit off before it returned at bit 398. With
ACQ_KI 4 it stands at -5,824 there (``make loop-lock``).

Slips of either sign are at least ``ALS_SLIP_GAP`` (64) track-1 bits apart, and no cycle carries two
slips. The step pairing and the metric spread rely on this, and the guard count enforces it for every loop
word, gain, reader sample and read gate. A slip holds off the next wrap for 63 bits, which are normal
whatever ``tau`` is, and the clamp keeps ``tau`` within -3/8 and 11/8 meanwhile. Outside a guard a bit
that does not slip starts with ``tau`` at or above -1/8 and below 9/8, and ``|w| < 1/4``, so the clamp
never acts there. A slip leaves ``tau`` between -3/8 and 7/8. ``tau`` therefore stays in the range it has
without the guard, and the sample positions, the interpolator window, the phase bins and the step former
meet no new case. A normal sample inside a guard can lie anywhere in that range, and its bin is clamped as
in the hysteresis band. The guard delays a wrap, and a clamp discards the phase that the loop asks for
beyond it. The timing error sees it as a phase error and pulls it back while it stays below half a bit,
and beyond that the loop can settle one track-2 bit off. At the specified offsets slips are about 2,000
bits apart, so the guard acts only where the phase turns back across the wrap soon after a slip, as in the
zero-noise read of ``read_at_limit``, or with gains above the stable range that the loop register holds,
which reach the loop's inputs only in the unit testbench (with ACQ_KP and ACQ_KI at 15 the loop without
the guard slipped once in about 15 bits on a near-full-scale tone).

Acquisition intervals
~~~~~~~~~~~~~~~~~~~~~

Every track-2 preamble is taken with the acquisition error and gains. An acquisition interval is
``ACQ_LEN`` intake cycles long and starts:

- at the first cycle ``c0`` of a read, which the loop takes from its own read start,
- at cycle ``c + 6`` when the track-2 framing enters preamble from data (after the sector's last bit), and
- at cycle ``c + 6`` when the track-2 framing moves from preamble to sync after a miss, because the missed
  sector's preamble has passed and the framing finds the next one while it stays in preamble,

where ``c`` is the intake cycle of the track-2 sample whose decision makes the move. The framing reports
both moves to the loop on one signal (frm_pre2).

A cycle of a read is an acquisition cycle when it lies in an interval, and a tracking cycle otherwise. A
start while an interval runs restarts it, so the interval ends ``ACQ_LEN`` cycles after the later start.
Moves in one intake cycle give one start. The framing goes to idle instead in the last cycle of a read
and at an overrun, so those give no start. An ``ACQ_LEN`` of zero gives no
interval, and the whole read is tracked.

A tracking error is applied only when no acquisition cycle lies between its own cycle and the cycle that
applies it, and a cycle that applies an acquisition error drops any tracking error due in it. Where the six
cycles before a start ``s`` are tracking cycles, their errors fall due in cycles ``s + 10`` to ``s + 15``,
together with the first six acquisition errors of the interval, and are dropped. At an interval's end the
cycles ``e + 10`` to ``e + 15``, with ``e`` the first tracking cycle, apply no error, also after an interval
shorter than six cycles. Tracking errors of acquisition cycles are never applied, so the lock count and the
gear count count only tracking errors applied outside ``s + 10`` to ``e + 15``.

With FHOLD of the GEAR register set, an interval that starts while T2_LOCK is set holds the frequency.
Its acquisition errors are applied with ACQ_KP alone (``F = 0``), so they pull the phase and leave ``I``,
and they do not clear the gear count. A locked loop took ``I`` from the tracked data field before, which
estimates the frequency far better than an interval of ACQ_LEN cycles. Without the hold, the interval of a
later preamble left ``I`` 1,163 units RMS off with the default noise, against 29 at the end of the data
field before it (section Data without timing information). An interval that starts with T2_LOCK clear
acquires the frequency as above, and FHOLD 0 makes every interval do so.

The choice is made per start ``s``, from T2_LOCK after the tracking errors applied up to cycle ``s - 1``,
and every acquisition error follows the choice of the latest start at or before its own intake cycle, so
a restart chooses again. The loop learns of a later start only when the start's first acquisition error
falls due in ``s + 10``, and it keeps the last eight values of T2_LOCK for the choice. The interval of a
read start always acquires the frequency, and so does a start that reaches the loop after the next read
has begun. After a loss T2_LOCK can rise again before the next preamble, and that interval then holds the
frequency as well. The slow gear has left ``I`` near its value before the loss, and the kick and ACQ_KP
pull in the phase.

An interval is counted in intake cycles. A slip neither ends nor stretches it, and the acquisition error
runs on across the slip and across the interval's bounds, because each error source keeps its history over
the whole read. A sync mark found during an interval does not end it, and the mark and data bits inside
it are then tracked with the acquisition error. The interval must also leave at least ``LOCK_ON``
tracking errors before the lock check at the mark, or a loop pulled in on the preamble is reported as
unlocked there. With the 512-bit preamble both hold when ``ACQ_LEN + LOCK_ON + PRE_DET / 2`` is at most
256, which is 147 with the defaults. At a read start T2_LOCK is set at the earliest
``ACQ_LEN + LOCK_ON + 15`` cycles after ``c0`` (130 cycles with the defaults), so a read must start at
least that long before the first mark. A loop that coasted through
an all-transition run, or that took a phase step, is therefore pulled in on the next preamble with the
acquisition gains, as at a read start.

Preamble tone estimate
~~~~~~~~~~~~~~~~~~~~~~

A track-2 preamble of 1100 is a tone at a quarter of the bit rate. Sampled once per track-2 bit, its phase
gives the timing error modulo one bit at every phase, including half a bit, where both error detectors
have zero mean and the loop would wait for noise to move it off. With EN of the TONE register set, every
acquisition interval begins with a tone estimate. The loop holds while the estimate is formed and then
corrects its phase in one kick through the loop word, so the acquisition error pulls in only the residue.

Both readers' interpolated samples of track-2 sample ``j`` are combined into

.. code-block:: text

   q[j] = 16 r2'[j] - CROSS r1'[j]

which removes the track-1 signal from reader 2 when CROSS/16 is the crosstalk of track 1 into reader 2
relative to reader 1. The track-1 preamble is a tone of the same frequency, and without this term its
crosstalk moves the estimate by up to about 0.15 bit. For an interval that starts in intake cycle ``s``,
the block holds the samples that the loop emits for the track-1 bits of intake cycles ``s`` to
``b = s + LEN - 1``, with ``j`` counted from the read start:

.. code-block:: text

   C = sum over the block of  q[j] for j mod 4 = 0,  -q[j] for j mod 4 = 2
   S = sum over the block of  q[j] for j mod 4 = 1,  -q[j] for j mod 4 = 3
   U = C + S
   V = S - C
   if |U| >= |V|:  x = |U|,  y = V if U >= 0, else -V
   else:           x = |V|,  y = -U if V >= 0, else U
   L = x
   a = 0
   for i = 1 to 4, with A = 19, 10, 5, 3:
       if y >= 0:  x' = x + (y >>> i),  y' = y - (x >>> i),  a = a + A[i]
       else:       x' = x - (y >>> i),  y' = y + (x >>> i),  a = a - A[i]
       x = x', y = y'
   e = a

The rotation by 45 degrees puts a sample on the bit centre at angle zero, and the fold into the quarter
turn around zero reduces the timing error modulo one bit. ``e`` is in units of 2^-6 bit and estimates
``tau`` less the channel's phase over the block. It takes only the values plus or minus 1, 7, 11, 17, 21,
27, 31 and 37. ``L`` is ``max(|U|, |V|)``, the level of the tone in the block.

A kick is made when ``L >= 2048`` and ``|e| >= THR``. The loop word of intake cycles ``b + 13`` and
``b + 14`` is then

.. code-block:: text

   w = clamp((I >>> 8) + P + Kq, -W_MAX, W_MAX)      Kq = (-e) << 16

and ``Kq`` is zero in every other cycle. ``P`` is zero in both cycles because of the hold, so the clamp
never cuts the kick, and over the four track-1 bits of the two cycles ``tau`` moves by ``-e/64`` bit. THR
of 0 or 1 kicks every block that passes the level test, and THR above 37 never kicks. A block whose level
is below 2048 (no preamble, or constant reader samples) makes no kick.

The errors of intake cycles ``s`` to ``b + 14`` are held: the loop applies no error of either kind in
cycles ``s + 10`` to ``b + 24``, where they fall due, and counts none, so ``P`` is zero, ``I`` and the lock
count keep their values, and the loop coasts on ``I``. The held acquisition errors clear the gear count as
in every interval that acquires the frequency, also when ``ACQ_LEN = LEN + 14`` leaves none to apply after
the hold. The tracking errors due in
those cycles are dropped as in every interval. The errors of cycles before ``s`` fall due in cycles ``s``
to ``s + 9`` and are applied or held by their own cycles, so the loop can still move while the first ten
cycles of the block are sampled. The interval then runs on with the acquisition error until its
end. An estimate and its hold are made only when ``LEN >= 1`` and ``LEN + 14 <= ACQ_LEN``, so LEN of zero
gives neither and the kick always ends inside the interval.

The hold follows the intake cycle of each error: an error of cycle ``c`` is held when ``c - s'`` is at most
``LEN + 13`` for the latest start ``s'`` at or before ``c``. A framing start in cycle ``s'`` cancels a block
that has not ended (``s' <= b``) and an estimate in progress, and begins a new block. It cancels the kick
of the block before only when ``s' <= b + 4``, because the loop learns of a framing start in stage 9 of
its cycle, after the words of later kick cycles have been formed. A later framing start leaves both
shares of that kick. A read start is seen at the intake, so it cancels every block, hold and kick of the
read before wherever it falls, also when a gap of a few cycles puts it between ``b + 5`` and the kick
cycles. A kick share is applied only to a word of the read that formed its block. Reset clears the sums,
the hold and the kick.

The kick is added through the loop word, which the loop adds once per emitted track-2 sample. A slip in
the four kick bits therefore adds one share of ``Kq`` (a track-2 slip) or drops one (a track-1 slip), so
a kick across the wrap moves ``tau`` by three to five shares instead of four, and the acquisition error
after the hold takes out the residue.

With XACQ set, the acquisition error takes ``sat8((q[j] + 8) >>> 4)`` in place of ``r2'[j]`` at the input
of its pre-equalizer, whether EN is set or not, and its delay stays 10 cycles. Its sign decisions then see
track 2 alone. The track-1 preamble, at the same frequency, otherwise moves the lock point of the
acquisition error by up to about 0.2 bit, which tracking must take out at its lower gain. With CROSS of
zero, XACQ gives ``r2'[j]`` exactly.

The double-precision twin has no tone estimate and no XACQ, so on reads that start near half a bit it
keeps the slow pull-in of the loop without them.

Burst hold
~~~~~~~~~~

A burst of reader noise makes the tracking error meaningless for as long as it lasts, and a loop that
follows it can leave the wrap one bit off, so every later bit of the sector is shifted. With EN of the
BURST register set, the loop holds instead and coasts on ``I`` until the errors are usable again.

The detector keeps a decaying sum ``B`` of the tracking errors' magnitudes. In every tracking cycle
``m`` of the loop (every cycle in which a tracking error falls due and would be applied without a hold),

.. code-block:: text

   B(m + 1) = B(m) - (B(m) >> 4) + |et(m)|
   trigger(m) = EN and B(m + 1) > 16 THR

so ``B`` is about 16 times the mean ``|et|`` of the last few tens of errors, and ``|et|`` of -1024 counts
as 1024. ``B`` stays at most 16,384.

The hold decides on a tracking error two cycles before the cycle that applies it, while the read gate is
high, so the cycles it counts run from a read's first cycle to the second cycle after the read gate falls,
whether a tracking error falls due in them or not (an acquisition cycle, for example). A trigger in cycle
``m`` holds the cycles ``m`` to ``m + LEN``. A hold is an unbroken run of held cycles. A trigger starts a
hold when the cycle before it is not held, and otherwise extends the running hold to ``m + LEN``, so a
trigger in the cycle right after a hold's last cycle extends that hold. Every tracking error that falls due
in a held cycle is dropped: ``P`` is zero, and ``I`` and the gear count keep their values, so the loop
coasts on ``I``. The lock count takes each dropped error as one outside LOCK_THR, because the loop does not
track while it holds. The dropped errors still update ``B``, so a burst holds the loop for as long as its
errors stay large, and for LEN cycles after that.

A hold that starts in cycle ``s`` is cut in cycle ``s + 4 MAX - 1`` (cycle ``s`` when MAX is zero) if it
is still held in that cycle, also when its last trigger and LEN would end it there. So every hold lasts
at most ``max(4 MAX, 1)`` cycles, whatever LEN is. Only a cut bars triggers. After a cut none is taken
until a tracking cycle later than the cut cycle has ``B(m + 1)`` at or below ``16 THR``, so the cycle after
a cut is never held and a cut hold is never extended. A hold that runs out LEN cycles after its last
trigger, before its cut cycle, bars nothing. Note that the bound limits each hold and not the share of
held cycles: at LEN 16, triggers 18 cycles apart hold 17 of every 18 cycles with no cut.

The bound is needed because the detector cannot tell a burst from a large phase error. Near half a bit of
phase error the tracking errors are large and of either sign, so a half-bit step after an acquisition
interval starts holds as well. With the defaults T2_LOCK still falls 57 to 95 bits after such a step, as
without the hold, and the phase returns within 0.1 bit 1,291 to 1,497 bits after it, against 653 to 749
bits without the hold (``make loop-burst``, the reads of ``lock_loss_pos`` and ``lock_loss_neg`` on four
seeds).

Acquisition errors and the kick are never held. A burst over a preamble is therefore followed by the
acquisition error, and it can leave the loop a whole bit off until the next preamble. The tracking errors of
a read's last 16 intake cycles fall due in the 16 cycles after the read gate falls. The errors due in the
first two of those cycles update ``B``, can be held and can start a hold, which HOLDCNT counts, and one that
is not held changes only loop state that the next read start clears. The errors due in the later 14 cycles
are neither applied nor held and leave ``B`` as it is. A hold that runs when the gate falls keeps its state,
holds nothing after those two cycles and is ended by the next read start. Reset and a read start clear
``B``, end a hold and lift the bar.

The loop sees a tracking error only in the cycle that applies it, 16 cycles after its intake cycle. The
hold therefore drops the error that raises ``B`` above the threshold and every later one. The errors of the
intake cycles between the first sample of a burst and that error fall due earlier and are applied. Under
a burst of sigma 40 this is one to three errors, because a single error near full scale raises ``B`` by
up to 1,024.

The defaults were chosen from the bit-exact model (``make loop-burst``). The largest ``B`` over every
tracking cycle of the 24 three-sector reads of ``make lock`` (1,340,952 errors) is 629, and over the three
six-sector reads of ``make ber`` (335,160 errors) 797, at 26 dB. On the read of ``wrap_noise_burst`` without
the hold, on ten seeds at plus and minus 5x10^-4, it reaches 1,041 to 1,721 under a sigma-10 burst and 2,440
to 3,599 under a sigma-40 burst. A threshold of ``16 x 56 = 896`` gives no hold on any of the noise reads
and holds the loop under every burst. A single ``|et|`` above a threshold separates less well: its largest
value is 247 at the default noise and 304 to 434 under a sigma-10 burst.

Without the hold, the sigma-40 burst left one track-2 slip too many or too few on all ten seeds, and the
sigma-10 burst on one of them, so 12,300 to 13,100 later track-2 bits of the sector were wrong. With the
hold no read has an extra or missing slip or a wrong bit outside the spared span. A sigma-10 burst is held
for 91 to 148 of its cycles in one to three holds, and a sigma-40 burst for 178 to 191 cycles in one.

Data without timing information
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An all-transition pattern (1010) puts all its energy at half the bit rate. The ADCs sample at the track-1
bit rate, so they see such a track-2 pattern only through its cosine component. Its amplitude in the
samples of both readers falls with the relative phase as ``|cos(pi tau)|`` and drops below one ADC step
near ``tau = 1/2``. Because ``z`` and the decisions both alternate, the timing error is exactly zero for
this pattern at every phase, and no baud-rate detector can get timing from it.

The samples still hold the pattern at every phase but ``tau = 1/2``, at 0.59 of its amplitude at 0.30
bit. The double-precision twin of the reference model, run on the channel's true phase and detecting over
the whole read, decides every track-2 bit of two sectors of 1010 right in pass 1 at zero noise and
+2x10^-4, against long runs on track 1 and against 1010 on track 1 (``make twin-alltrans``, 73,728 bits
each). With the windows of this manual and all-zero warm-up start metrics (``WARM_PEN`` 0) the same
twin decides wrong only bits between 0.40 and 0.60 bit of relative phase, 2,112 and 2,048 bits of the two
sectors against long runs and 256 and 320 against 1010. There the 1010 pattern and its inverse differ
little in every step, and a warm-up of 32 steps from zero metrics does not tell them apart, so whole
windows come out inverted. This is why the warm-ups start from the early decisions (Windows). At zero
noise every decision must equal the written bit, inside that band as well.

During such a run ``P`` is zero and ``I`` keeps its value, so the loop coasts at the frequency it had
when the run began, and slips follow that frequency. The phase error grows by the integrator's frequency
error every bit. A data field of 36,864 bits of 1010 stays within 1/4 bit of the true phase only when
``I`` is within 6.8x10^-6 bit per bit (114 units) of the offset as the run begins.

The slow gear brings ``I`` near that bound within a data field of random data, but not by the start of the
first data field of a read. That start comes about 190 tracking errors after the acquisition interval of
the read start, all in the fast gear, which has not settled by then. A slow gear that starts earlier holds
an unsettled ``I`` and makes the preamble-end error larger, and with GEAR_LEN 64 or 128 the first preamble
of a read was not locked within 400 bits. The tracking errors of the preamble's end and the sync mark are
applied 16 cycles late, still in the fast gear, so a 1010 field coasts on the value of ``I`` some 64 bits
into the field rather than on its value at the first bit.

Later preambles are taken on a locked loop, so their intervals hold the frequency (section Acquisition
intervals). After a tracked data field ``I`` then keeps the slow gear's value into the next field. After a
field that coasted, the kick corrects the phase that the coast gathered and ``I`` keeps the value that the
field coasted on. The tone estimate cannot correct ``I`` as well, because it cannot tell the phase of a
coast from a phase step of the written data at the preamble, which a sector written on its own can carry,
and because a coast that ends more than half a bit off folds it to the other sign (design review N1, N2).
Without the hold, the acquisition interval of
a later preamble left ``I`` some 900 units off on a loop that had coasted through a 1010 field, and the
fast gear it restarted had not pulled it back by the data field. GEAR_LEN of 1023 was chosen to pull back
that excursion. With the hold only the first preamble of a read and an interval after a loss take the fast
gear. With GEAR_LEN 511 the first 1010 field coasts on the same value and the data field ends are
slightly worse (32 units RMS and 81 worst, against 30 and 75), so GEAR_LEN stays at 1023.

The bit-exact model with the default LOOP register gives the following integrator errors (``make
loop-freq``), with the default noise on the three-sector reads of ``make lock`` and at zero noise on the
reads of ``all_transition``, ``long_runs_t1`` and ``long_runs_t2`` at +2x10^-4. TONE is at its reset value
in the first two columns and at 0x04100800 (no tone estimate, no XACQ) in the last.

.. list-table::
   :header-rows: 1

   * - where
     - reads
     - GEAR 0x03FF0005 (FHOLD 0)
     - GEAR reset (FHOLD 1)
     - GEAR reset, TONE 0x04100800
   * - first preamble end
     - default noise, 24 reads
     - 2,114 RMS, 3,624 worst
     - 2,114 RMS, 3,624 worst
     - 4,208 RMS, 7,167 worst
   * - later preamble ends
     - default noise, 48 sectors
     - 1,163 RMS, 2,654 worst
     - 64 RMS, 189 worst
     - 220 RMS, 455 worst
   * - data field ends
     - default noise, 72 sectors
     - 29 RMS, 75 worst
     - 30 RMS, 75 worst
     - 30 RMS, 75 worst
   * - 1010 data field, first bit
     - zero noise, 6 fields
     - +81 to +565
     - +31 to +245
     - -271 to -1,343
   * - 1010 data field, bit 64
     - zero noise, 6 fields
     - +209 to +409
     - +25 to +240
     - -276 to -1,271

With the hold the error at the end of a later preamble is close to that at the end of a data field. The
first field of every read coasts on +209 to +221 units and misses the bound by a factor of 2, with or
without the hold. The hold carries that value into the second field, which coasts on +230 and +240 units
on the reads with 1010 on track 2, against +332 to +409 units without the hold. The long runs of
``long_runs_t2`` carry timing, so its second field starts at +25 units. Without the tone estimate the first
preamble leaves ``I`` twice as far off, there is no kick, and the hold keeps the first field's value into
the second field. At the end of a data field ``I`` is within the bound on all 72 sectors, so a 1010 run
that begins late in a long data field can coast through 36,864 bits.

Estimators other than the loop do little better on the samples of a short first preamble. At zero noise
the rounding error of the 7-bit reader codes repeats with the preamble's period of four bits and changes
only as the relative phase drifts, and it does not average out within a preamble. ``make freq-bound``
estimates the offset outside the model from the samples of the 24 reads of ``make loop-late`` at plus or
minus 2x10^-4 in three ways.
The tone estimate demodulates ``16 x2 - 4 x1`` at a quarter of the sample rate in blocks of 32 samples,
with 8 samples dropped at each end of the window, and fits a line to the block phases. The channel fit
knows every parameter of the channel except track 2's phase and offset and fits them to the codes of
both readers by least squares. Errors are in units of 2^-24 bit per bit, over 24 reads.

.. list-table::
   :header-rows: 1

   * - estimate
     - read start to preamble end
     - track 2's whole preamble
   * - tone estimate on the reader codes
     - 780 worst, 385 RMS, 9 reads within 114
     - 905 worst, 316 RMS, 9 reads within 114
   * - tone estimate on unquantized samples
     - 48 worst, 32 RMS, 24 reads within 114
     - 50 worst, 32 RMS, 24 reads within 114
   * - channel fit to the reader codes
     - 511 worst, 245 RMS, 9 reads within 114
     - 542 worst, 176 RMS, 15 reads within 114

The offsets at which some phase of the known channel reproduces every code lie within 50 units of the
true offset on every read. The samples therefore hold the frequency, but neither estimate on the codes
reaches it.

A long run lets the phase error of the coasting loop grow past half a bit, after which the decisions follow the shifted copy of the pattern. The
acquisition interval of the next preamble pulls the loop in again. A run also leaves the lock count
rising, because its timing errors are zero.

LMS does not adapt on 1010 data at zero noise. With the default MU of 10 an accumulator moves only when
``e x`` reaches 512 in magnitude, and on this pattern both the errors and the samples are small. Over the
9,211 known-data updates of two sectors of 1010 on both tracks at +2x10^-4 every tap delta is zero, while
two sectors of random data on the same channel give 3,495 nonzero deltas of F12 and 2,372 of F22
(``make lms-alltrans``).

Framing and steps (als_frm)
---------------------------

Early decisions come from a one-tap decision-feedback slicer per track, starting from -1 at each read.
Decision ``A^[n]`` is taken on ``y1[n]`` and is the early decision of bit ``a[n - 5]``. Decision ``B^[j]``
is taken on ``y2[j]`` after the estimated cross-track part ``x2[j]`` has been removed:

.. code-block:: text

   A^[n] = +1 when y1[n] - g1 A^[n-1] >= 0,           otherwise -1
   B^[j] = +1 when y2[j] - x2[j] - f1 B^[j-1] >= 0,   otherwise -1

The cross-track part is the track-1 share of ``E2`` for the step that takes ``y2[j]``, with early
decisions in place of the bits. Every track-1 bit ``k`` from -5 on offers places to the track-2 samples in
order of ``k``: a normal bit one normal place, a track-2 slip bit a slip place and then a normal place, and
a track-1 slip bit none. Bits before the read are normal with bin 8. Sample ``y2[j]`` takes place ``j``,
which is its step in the step pairing and puts the tail sample of a read in a place of bit ``N - 5``. For a
place of bit ``k``:

.. code-block:: text

   S[j]  = (32 - t) d0 A'[k+5] + (t d0 + (32 - t) d1) A'[k+4] + t d1 A'[k+3]
   x2[j] = (S[j] + 16) >>> 5

with ``t = 2 bin[k] + 1`` for a normal place and ``t = 32`` for a slip place, which is the snapped form of
the signal model. The taps are those of the bank that ``y2[j]`` carries. ``A'[n]`` is ``A^[n]`` if
``y1[n]`` reaches als_frm in the intake cycle of ``y2[j]`` or earlier, -1 for ``n < 0``, and 0 otherwise.
Only ``A'[k+5]`` of a normal place can be 0. This happens for the tail sample, and where the loop emits
the sample one bit early because of a track-2 slip among bits ``k + 1`` to ``k + 4``. In tracking that puts
bit ``k`` at bin 14 or 15, with the missing term at most 3/32 of ``d0``. In acquisition the loop word can
be larger and the missing term up to 27/32 of ``d0``, which only the preamble count sees, because
acquisition takes its error from its own sign decisions.

Track 1 keeps the slicer without a cross term. Its cross-track part would need the track-2 decision of the
sample after the partner, which the loop emits in the same cycle as ``y1[n]`` or one cycle later, while the
track-2 slicer already waits on the track-1 decisions of its cycle. The track-1 decisions do not steer the
track-2 loop. They feed the track-1 framing, the track-1 timing error and decision-directed LMS.

Each track runs its own framing state machine on its decisions.

.. list-table::
   :header-rows: 1

   * - state
     - leaves when
   * - idle
     - the read starts (to preamble)
   * - preamble
     - ``PRE_DET`` consecutive bits have ``d[k] != d[k-2]`` (to sync)
   * - sync
     - the last 32 decisions differ from the track's mark in at most ``SYNC_TOL`` bits (to data; the next
       bit is data bit 0), or ``SYNC_WIN`` bits passed without that (miss, to preamble)
   * - data
     - 36,864 data bits passed (to preamble)

Mark bit 31 is the first bit written. A match on the last bit of the window is a match. The preamble count
restarts at zero on entry to preamble and on every bit that breaks the pattern, and the bit that completes
it moves the track to sync. The mark is compared from the next bit on, and the window counts the bits
compared. The end of a read sends every track to idle. A track in data at that point has a truncated
sector, whose last received bit is its last bit; a track in sync at that point has no miss.

Steps are formed per intake cycle in time order. Intake cycle ``c`` of a read (``n = 2 (c - c0)``)
forms the steps of track-1 bits ``n - 5`` and ``n - 4``, whose decisions come from its own samples
``y1[n]`` and ``y1[n + 1]``. For each of the two bits the track-2 slip step comes first where there is one,
then the normal or track-1 slip step. A cycle forms at most three steps and at most two are issued to the
pass per cycle. The step FIFO holds 512 records, which covers the read-length limit of 320 surplus steps.
Each step is held at least for the sync search latency, so its framing flags and known bits are final when
it is issued.

The FIFO counts the steps it holds as every step formed, closing and tail steps included, less every real
step issued to the pass. Intake cycle ``c`` of a read overruns when that count, after the steps of intake
cycles up to ``c - 1`` and the issues in cycles up to ``c + 14``, plus the steps that ``c`` forms exceeds
506. The threshold leaves room for the three steps of the overrunning cycle, its tail and closing steps
and one spare record, so the overrunning cycle is kept whole. Its sectors end there as truncated, with the
last flag on the last bit that the cycle decides, and the closing step follows. The steps of every later
intake cycle of the read are dropped and its framing stays idle until the read gate falls. The cycle sets
the sticky overrun bit, and the truncation bit of each track whose sector it ends.

The time stamp of the step of bit ``k`` is the intake cycle of ``y1[k + 5]``, which is ``c0 + (k + 5) div
2``, modulo 4096. A track-2 slip step carries the stamp of the normal step after it. The tail slip2 step
and the closing step carry the stamp of the step before them, and the closing step is the last real step of
the read and carries the end-of-read flag. Padding steps follow it. They carry that step's bank bit and
stamp, zero samples, bin 0 and no flags. The first step of a read carries the start-of-read flag. A slip
step carries bin 0 and a zero sample for the track it does not advance.

Known data enters per track as two bits per beat, earlier bit in bit 0, with a first-of-sector flag on the
beat holding data bit 0. A 64-bit FIFO per track is filled ahead. Each read takes only its own beats. The
known-data ready is low while the read gate is low, and when a read ends (its last intake cycle reaches the
known-data stage) both FIFOs are emptied, beats still in the two-cycle intake delay included, any discard in
progress is cancelled, and the count of first beats to discard (below) is cleared. The next read's beats are
supplied after its gate rises, and the preamble detection and sync mark leave time to fill the FIFO before the
first data bit.

At a sector's data bit 0 the FIFO head must be a first beat, and known bits are then consumed one per data
bit, in the order in which the bits are decided. The known bit of a data bit is taken when the framing sees
its decision. Let ``c`` be the intake cycle of the equalized sample that decides the bit (``y1[n]`` for
track-1 bit ``n - 5``, and the track-2 sample for its bit). Only beats accepted at the known-data port in
cycle ``c + 12`` or earlier can supply that bit. A beat accepted later counts as absent for it, so the bit
is an underrun if the FIFO holds nothing else. The known bit and its valid flag then travel unchanged with
the step that adds the bit.

A sync miss, a truncated sector, a head that is not a first beat at data bit 0, an empty FIFO when a bit is
needed (underrun) or a first beat at the head after data bit 0 ends the sector's known bits. The rest of the
sector is marked invalid, and beats are discarded up to the next first beat. Where the sector's own first
beat was never consumed (a sync miss, or an empty or non-first head at data bit 0), it is discarded as well.
Such sectors are counted, two in a cycle whose track-2 bits hold two misses. A first beat that the discard
meets while the count is not zero is discarded and takes one off the count, and the discard stops at a first
beat that finds the count at zero. A sector whose data bit 0 comes while the count is not zero, for example
while the first beat of a sector whose mark was missed has not yet arrived, has no first beat of its own at
the head, even where a first beat is there, and adds one to the count. A count of 15 no longer changes until
the read ends, so every later beat of the read is discarded rather than given to the wrong sector. A first
beat met after data bit 0 belongs to the next sector, so it stays at the head and the sector's missing bits
count as an underrun. An underrun of a bit decided by a sample of intake cycle ``c`` sets the sticky
underrun bit when LMS_EN and LMS_KD, as set by CTRL writes that complete up to cycle ``c + 15``, are both
set.

The alignment FIFO (512 x 18 bits) holds the two samples and the two early decisions of every issued
step until pass 1 has delivered that step's LLRs, in order. From there they travel with the noise
predictor's pipeline.

Noise predictor (als_nnp)
-------------------------

The predictor takes the steps in the order in which they leave pass 1, each with its record, its two
pass-1 LLRs and its two samples from the first alignment FIFO. For step ``k`` it forms 20 inputs from the
five steps ``k - 2`` to ``k + 2`` of the same read and evaluates a perceptron of four hidden layers of eight
neurons and two linear outputs, which are the noise estimates ``n1`` and ``n2`` of the step's samples. The
step then leaves for pass 2 with its record unchanged and its samples replaced:

.. code-block:: text

   normal step:   y1' = sat8(y1 - n1)   y2' = sat8(y2 - n2)
   slip2 step:    y1' = 0               y2' = sat8(y2 - n2)
   slip1 step:    y1' = sat8(y1 - n1)   y2' = 0
   padding step:  y1' = 0               y2' = 0
   first step:    y1' = 0               y2' as for its type

The first step of a read (record flag SOR) keeps ``y1' = 0`` whatever its type, because its ``y1`` is the
placeholder ``y1[-1] = 0`` and pass 2 must see the same zero that pass 1 used.

Inputs are numbered ``i = 0..19``. With ``d = -2..2`` the offset of a neighbour from step ``k``:

.. code-block:: text

   x[2 + d]  = y1 of step k + d          x[12 + d] = sat8(L1 >>> LLR_SHIFT) of step k + d
   x[7 + d]  = y2 of step k + d          x[17 + d] = sat8(L2 >>> LLR_SHIFT) of step k + d

where ``L1`` and ``L2`` are the 14-bit pass-1 LLRs. Both inputs of a track are zero for a step that does
not advance that track, and all four are zero for a padding step and for a neighbour outside the read of
step ``k`` (before its first step or after its last real step). Every weight, bias and shift of a step is
taken from the bank that the step's own bank bit names. This includes the LLR_SHIFT applied to the LLRs of
its neighbours, which may carry the other bank bit.

Weights, biases and activations are 8-bit signed. Weight ``n`` and bias ``m`` of the bank layout are
placed as follows, for neuron ``j = 0..7`` of hidden layer ``l = 1..4`` and output ``o = 0, 1``:

.. code-block:: text

   layer 1:       w[20 j + i]                 i = 0..19    bias b[j]
   layer l > 1:   w[160 + 64 (l - 2) + 8 j + i]  i = 0..7  bias b[8 (l - 1) + j]
   output:        w[352 + 8 o + i]            i = 0..7     bias b[32 + o]

Each neuron sums its products exactly in a 21-bit accumulator, which cannot overflow with 8-bit operands,
then rounds, shifts, adds its bias and saturates:

.. code-block:: text

   acc = sum_i w x                                        (21 bits)
   u   = sat8(((acc + r(S)) >>> S) + b)                   r(S) = 2^(S-1) for S > 0, else 0
   hidden neuron:  h = tanh_pl(u)     S = L1_SHIFT in layer 1, HID_SHIFT in layers 2 to 4
   output o:       n(o+1) = u         S = OUT_SHIFT

The hidden activations ``h`` are in units of 1/128 and ``u`` at a hidden neuron is in units of 1/32, so
the activation covers inputs from -4 to +4. ``tanh_pl`` is a 32-segment piecewise-linear table over that
range:

.. code-block:: text

   T[s]      = round(127 tanh(s / 4))        s = -16..16, halves rounded away from zero
   s         = u >>> 3                       off = u & 7
   tanh_pl(u) = T[s] + (((T[s+1] - T[s]) off + 4) >>> 3)

The table is the only generated RTL and is written by its generator script. The estimates are in units of
the sample. All weights, biases and shifts zero, which is their reset value, gives zero estimates, so
pass 2 then repeats pass 1 exactly.

The window has five places, which hold steps ``k + 2`` (the newest) to ``k - 2``. Every cycle has two
slots, lane 0 first. A slot in which a step arrives moves the window by one place, entering the step at
the newest place. A slot without a step moves it by one place as well, entering an empty place, when each
of the two places in front of the middle is empty or holds a padding step. Otherwise it leaves the window
as it is. Every move evaluates the step that comes to the middle place. An empty place gives zero inputs.
Within a read a step is therefore evaluated in the slot in which step ``k + 2`` arrives. The padding at
the end of a read is evaluated in later slots without a step, so no step waits for the next read. Only the
step's own record, samples and early decisions travel with the pipeline, which replaces a second alignment
FIFO. Steps leave the predictor in order, at most two per cycle, with lane 1 valid only with lane 0,
``ALS_NNP_LAT`` cycles after the cycle of the move that evaluated them.

Second pass
~~~~~~~~~~~

Pass 2 is a second instance of the detector pass with the same arithmetic, window schedule and target,
fed with the cleaned steps. Every step leaves it exactly once and in order, padding and look-ahead
included, and als_out takes its LLRs. A bank's draining ends when the first step carrying the other bank
has left pass 2, or when the pipeline up to pass 2 is empty, as the register section gives.

Output (als_out)
----------------

Each LLR is scaled and saturated to six bits, and never zero:

.. code-block:: text

   m = min(31, (|L| * LLR_SCALE + 128) >> 8);  if m = 0 then m = 1
   out = +m when L > 0, otherwise -m

Steps are split into per-track bit streams: a normal step carries one bit of each track, a slip step one
bit of its advancing track, and padding none. Only data bits are kept. Bits are packed two per beat from
data bit 0 of each sector, and a sector's last bit (or its last received bit) ends its beat with tlast.
Each beat is due at the stamp of its earlier bit plus ``LATENCY``. A beat leaves at the later of its due
time and one cycle after the previous beat of its track, while the sink is ready. For track 1 this is its
due time unless the beat before it left late, because the earlier bits of two beats in a row of a sector
are two track-1 bits apart and so fall due one cycle apart. The output path takes 7 cycles from pass 2 to the port. A beat whose later bit
leaves pass 2 fewer than 7 cycles before its due time is late: it leaves 7 cycles after that bit, or one cycle after the previous beat if
that is later, and sets the sticky late bit. A beat that has fallen due stays due however long the sink
stalls.

Each track has a 256-beat buffer besides the beat on the port and the one behind it. A beat enters the
buffer two cycles after its later bit leaves pass 2, and of two beats of a track that complete in one
cycle the second enters a cycle later. Every beat waits in the buffer from its entry, also before it is
due, so the sink stall that a stream survives shrinks as LATENCY grows. With the depths of the latency
budget a stream at full rate holds about ``LATENCY - 419`` beats and survives a stall of about
``675 - LATENCY`` cycles (85 at the default LATENCY). A beat is dropped
when 256 beats wait at the start of its cycle, even if one leaves in that cycle. A dropped beat is
counted and sets the sticky overflow bit. A beat with tlast that finds the buffer full is kept in a
one-deep register instead and is not counted. While it is held, every later beat of the stream is dropped,
and later sector ends are counted. The held beat is written into the buffer as soon as a slot is free,
before any later beat, and a beat arriving in that cycle is dropped. It is late only by the rule above,
never for the time it waited. Beats are accepted again from the next sector's first beat. The sink
therefore sees the stalled sector end with its tlast beat and never sees two sectors merged.

Registers and banks (als_csr)
-----------------------------

Two banks each hold the 48 FIR coefficients, the 2-D target, and the perceptron weights, biases and
shifts. Each bank is active, draining or free. After reset bank 0 is active and bank 1 is free. Software
writes only a free bank. The bank bit is attached to every sample at the intake and travels with it and
with its step. A step carries the bank bit of the intake cycle of its stamp, also where its samples come
from other intake cycles, and a y2 sample and its shaped decisions use the bank of the intake cycle that
emits it.

A swap written in cycle ``q`` is pending from cycle ``q + 1``. It waits while the other bank is still
draining, and in both cycles of the access phase of an APB write addressed to the other bank, whatever its
response. The response is decided in the first cycle and the write takes effect in the second, so a swap in
either cycle would let the write land in the bank that has just become active. Otherwise it is applied at
the first cycle ``p`` at which the read gate is low, or at which both tracks' framing, as updated by the
decisions of intake cycles up to ``p - 16``, is in idle or preamble. Samples of intake cycle ``p + 1`` and
later carry the new bank bit. A swap therefore happens at once between reads, and within a read only where
neither track is in sync or data, so no sector of either track mixes banks. Sync counts as in use because
a framing in sync can find its mark within the 16 cycles by which the rule lags the samples. A framing
leaves preamble for sync ``PRE_DET`` bits after its sector's end. Where every mark is found, both framings
are therefore in idle or preamble at once within a read only at its start and where the two tracks'
sector ends lie within about ``PRE_DET`` bits of each other. Otherwise a swap written in a read waits
for the read gate to fall. The old bank drains until the first step carrying the new bank has left the
last pass, or until the pipeline up to pass 2 is empty, and is then free. The pipeline up to pass 2 is
empty once the read gate has been low for 16 cycles and als_frm, als_nnp and both passes hold no step.
Beats that wait in als_out, for example behind a stalled sink, do not extend the drain. They were scaled
with LLR_SCALE of DET on entry, and no unit after pass 2 reads a bank. After a swap applied in the cycle
just before a read's first cycle, the read's first samples count as in the pipeline, so the old bank is
free only once the read's first step has left pass 2.

The capture SRAM sits on the issued steps of als_frm. The steps are registered on entry, the capture
state and step count are updated from both lanes in the next cycle, and the resulting writes are
registered once more before they reach the two 2,048 x 39 macros, which is why the capture is done
three cycles after the issue of its last step. The same stage counts every issued step modulo 64, from
zero at a read's first step, and copies the count of step 0 into CAPPOS. Because a cycle's two steps are consecutive and step ``i``
goes to macro ``i mod 2``, each macro takes at most one write a cycle, and the lane that feeds a macro
follows the parity of the count. APB reads use the same single port. They are issued in the setup cycle
and only while the capture is done, when no write can be pending, so the two never meet.

Memories
--------

.. list-table::
   :header-rows: 1

   * - memory
     - size
     - kind
   * - step buffers, per pass, three copies
     - 176 x 2 step records without the early decisions
     - 1R1W RAM
   * - forward-metric store, per engine
     - 64 x 192 bits
     - 1R1W RAM
   * - reorder buffer, per engine
     - 64 x 2 LLRs
     - flops
   * - record queue, per pass
     - 2 x 256 x 31 bits
     - 1R1W RAM
   * - warm-up results, per engine
     - 3 x 192 bits
     - flops
   * - step FIFO
     - 512 step records
     - 1R1W RAM
   * - alignment FIFO
     - 512 x 18 bits
     - 1R1W RAM
   * - perceptron window and matched store
     - 2 lanes x pipeline depth x 49 bits
     - flops
   * - output buffers, per track
     - 256 beats
     - 1R1W RAM
   * - capture SRAM
     - 2 x 2,048 x 39 bits
     - single-port macros

Latency budget
--------------

The depths are counted from the stamp of a step at full arrival. The depth to the issue of a step (20
cycles in all) and the two passes were measured in the top-level testbench. The noise predictor takes
``ALS_NNP_LAT`` (21 cycles) after the cycle in which step k + 2 arrives, and the output path is fixed by
als_out. The passes follow the start rule of the detector, which gives the worst case below.

.. list-table::
   :header-rows: 1

   * - stage
     - cycles
   * - intake
     - 2
   * - interpolation, with the matched delay on track 1
     - 6
   * - FIR
     - 4
   * - decisions and step forming, with the hold for the sync search
     - 8
   * - pass 1 (window schedule 174, pipeline 12), one more when the read's steps issue from an odd cycle
     - 187
   * - noise predictor, with the wait for step k + 2
     - 22
   * - pass 2, whose windows always start from an even cycle
     - 186
   * - scaling, packing and the output buffer
     - 7
   * - pipeline
     - 422
   * - programmed latency (default)
     - 590
   * - output backlog of track 2 at +5x10^-4, at most
     - 10
   * - largest latency of an LLR
     - 600, within the limit of 600

The rest of the latency is held in als_out. A beat is due at the stamp of its earlier bit, and its later
bit can carry a stamp one cycle later, so the later bit's step must reach the port within ``LATENCY - 1``
cycles of its own stamp. At the default latency the pipeline leaves 167 of those 589 cycles. At
+5x10^-4 the step stream runs at 2.001 steps per cycle against the two a pass takes, so the step FIFO fills
by about one step per 1,000 cycles, and every two surplus steps delay the steps behind them by one cycle.
The 320 surplus steps of the read-length limit take 160 cycles, so the limit is met with 7 cycles to
spare. A beat whose two bits are a cycle apart turns late once the backlog delays its later bit's step by
168 cycles, which takes 335 or 336 surplus steps, depending on the lane in which the steps issue. A beat
whose bits share a stamp turns late at 169 cycles. Both figures hold for the pipeline of 422 cycles. A read
whose steps issue from an even cycle takes 394 cycles from the issue of a step to its exit from pass 2,
one less than the table gives, and turns late one cycle of backlog later. Which kind a track has depends on the parity of its
data bit 0, and on track 2 it changes with every track-2 slip.

Track 2 delivers its bits at up to 2.001 per cycle against the one beat of two bits that its port takes
per cycle. Within a sector its beats fall behind their due times by half a cycle for every surplus step
of the sector, so by at most 10 cycles for the 19 surplus steps of a sector at +5x10^-4, and they catch up
in the next preamble. The largest latency of an LLR is therefore ``LATENCY + 10``, which is 600 cycles at
the default latency. On every LLR of 18 full sectors per track, ``make latency-hist`` measured at most 590
on track 1 and 600 on track 2 at +5x10^-4, and 590 on both tracks at -5x10^-4.

Between reads the backlog, the closing and tail steps and up to 95 padding steps of the last window must
drain before the next read's first step is issued. At the limit that is 417 steps, or 209 cycles at two
steps per cycle, which sets the minimum read-gate gap of the interface manual.

Errors, limits and reset
------------------------

.. list-table::
   :header-rows: 1

   * - condition
     - behaviour
   * - sync mark not found in its window
     - the sector is not delivered, its known bits are discarded, sticky miss bit and counter per track
   * - track-2 loop not locked at the sync mark
     - lock status cleared and sticky lock-loss bit set, data still delivered; the loop counts as locked
       when T2_LOCK is set after intake cycle ``c + 6``, where ``c`` is the intake cycle of the track-2
       sample that decides the last bit of the mark
   * - read gate falls inside a sector
     - received bits are delivered, tlast on the last received bit, sticky truncation bit
   * - read beyond the read-length limit
     - beats whose steps the backlog delays past the late rule of als_out leave late with the sticky late
       bit; at a step FIFO overrun, open sectors end as
       truncated with the sticky truncation bit of their track, and later steps are dropped until the read
       gate falls, with the sticky overrun bit
   * - sink holds tready low past the output buffer
     - the overflow rule of als_out
   * - known-data FIFO empty when a bit is needed, data bit 0 included, where beats still being
       discarded count as absent, or its head a first beat when a bit after data bit 0 is needed
     - the rest of the sector's known bits are invalid, sticky underrun bit
   * - read gate falls with known-data beats left
     - the beats are dropped, the next read starts with empty known-data FIFOs
   * - reader sample absent during a read
     - replaced by zero, sticky gap bit
   * - APB access to an unmapped address, a write to a bank in use, a capture read before a capture is done
     - PSLVERR; a write has no effect and a read returns zero

Reset clears every control register, bank and status bit, empties every FIFO and buffer, and drops any
sector in progress without tlast. Reset is asserted asynchronously and released through a two-flop
synchronizer. Until the release is synchronized, tvalid, known-data ready and PREADY are low and the reader
samples are ignored. The first APB access after reset completes normally.
