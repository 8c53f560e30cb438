Allostasis-RDC interface
========================

The block has one clock and one active-low reset. Every port below is synchronous to ``clk`` except
``rst_n``, which is asserted asynchronously and released through the block's synchronizer. The arithmetic
behind each output is given in the architecture manual; this page gives what is seen at the ports and
registers.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - clk
     - in
     - 1
     - 575 MHz clock, also the track-1 bit clock divided by two
   * - rst_n
     - in
     - 1
     - asynchronous reset, active low
   * - adc_valid_i
     - in
     - 1
     - both readers' samples of this cycle are present
   * - adc_r1_i
     - in
     - 14
     - reader 1, two 7-bit samples, the earlier in bits 6:0
   * - adc_r2_i
     - in
     - 14
     - reader 2, same format
   * - read_gate_i
     - in
     - 1
     - high while a read is in progress; samples of cycles with the gate low are ignored
   * - kd1_valid_i, kd1_ready_o
     - in, out
     - 1, 1
     - track-1 known-data handshake, a beat moves when both are high
   * - kd1_data_i
     - in
     - 2
     - two known bits, the earlier in bit 0
   * - kd1_first_i
     - in
     - 1
     - the beat holds data bit 0 of a sector in bit 0
   * - kd2_valid_i, kd2_ready_o, kd2_data_i, kd2_first_i
     - 
     - 
     - track-2 known data, same format
   * - paddr_i
     - in
     - 16
     - APB4 address, byte address of a 32-bit word
   * - psel_i, penable_i, pwrite_i
     - in
     - 1 each
     - APB4 control
   * - pwdata_i
     - in
     - 32
     - write data
   * - pstrb_i
     - in
     - 4
     - write strobes; a write with any strobe low is refused with PSLVERR and has no effect
   * - pprot_i
     - in
     - 3
     - accepted and ignored
   * - pready_o
     - out
     - 1
     - access complete
   * - prdata_o
     - out
     - 32
     - read data, zero on an error
   * - pslverr_o
     - out
     - 1
     - access error, valid with pready_o
   * - t1_tvalid_o, t1_tready_i
     - out, in
     - 1, 1
     - track-1 AXI4-Stream handshake
   * - t1_tdata_o
     - out
     - 16
     - earlier LLR in bits 5:0, later LLR in bits 13:8, other bits zero, and bits 13:8 zero when tkeep is 01
   * - t1_tkeep_o
     - out
     - 2
     - byte enables; bit 1 is low when a sector ends on its earlier LLR
   * - t1_tlast_o
     - out
     - 1
     - the beat holds the last bit, or the last received bit, of a sector
   * - t2_tvalid_o, t2_tready_i, t2_tdata_o, t2_tkeep_o, t2_tlast_o
     - 
     - 
     - track-2 stream, same format
   * - te_valid_o
     - out
     - 1
     - the timing-error word is valid, for every cycle of a read at a fixed delay
   * - te_data_o
     - out
     - 10
     - Mueller-Muller timing error of track 1, signed, positive when the samples are late

An LLR is a 6-bit signed number in the range -31 to +31, never zero. A positive LLR is a decided 1. The
streams follow AXI4-Stream: tdata, tkeep and tlast hold while tvalid is high and tready is low.

Sector format
-------------

Each track carries back-to-back sectors of a preamble, a 32-bit sync mark and 36,864 data bits, with no
gap between sectors. The preamble is the 2T pattern 1100 repeated, 512 bits long by default. Data bits are
numbered per track from the first bit after the sync mark. Only data bits are delivered, in order, two per
beat from data bit 0. A read is expected to start in a preamble.

Read gate
---------

A read lasts while ``read_gate_i`` is high. Each track-2 slip of a read adds one step to the two per
cycle that the detector takes, and the read-length limit of the architecture manual allows 320 of them.
After a read the read gate must stay low for at least 50 cycles plus one cycle for every two track-2
slips of that read, which is 210 cycles after a read at the limit. The steps that the read left waiting,
its tail and closing steps and up to 95 padding steps are issued at two per cycle before the next read's
first step, and they take that long. After a shorter gap the next read starts behind, its beats can turn
late, and the delay grows from read to read.

Known data
----------

Known-data beats are taken only during a read. ``kd1_ready_o`` and ``kd2_ready_o`` follow the read gate one cycle
late, so they are low in every cycle after a cycle with the gate low. A beat accepted in the first cycle
with the gate low still belongs to the ending read. When the read ends, every beat of it that is still held
is dropped, so each read must be supplied with its own beats from its first sector's first beat, after its
gate rises. A beat waiting with ready low must hold while the gate is high and may be withdrawn once the
gate is low. Each sector is supplied with 18,432 beats, or fewer for a sector that the read cuts short,
and the first of them carries ``kd1_first_i`` (``kd2_first_i``).

Fixed latency
-------------

Intake cycles are counted from 0, which is the cycle sampled at the third rising edge of ``clk`` after
``rst_n`` rises. The sample of an LLR is the ADC sample that completes the equalized sample of its
track-1 bit, and the intake cycle of that sample is the LLR's stamp. The equalizer's main taps are taps 5
and 6, so a track-1 bit is written five samples before its sample, and a truncated sector ends with the bit
written five samples before the read gate falls. A track-2 LLR takes the sample of its partner, the
track-1 bit of the same step, or of the next track-1 bit for a slip bit. A slip bit in the tail step of a
read has no next track-1 bit in the read and takes the stamp of the step before it, the read's last intake
cycle. The latency of an LLR is the first cycle in which its beat is on the port with tvalid high, less its
stamp.

Each beat is due ``LATENCY`` cycles after the stamp of its earlier LLR. A track-1 beat appears on the port
exactly at its due time when the sink is ready. Its earlier LLR therefore has a latency of exactly
``LATENCY``, and its later LLR, whose stamp can be one cycle later, a latency of ``LATENCY`` or
``LATENCY - 1``. A track-2 beat appears at the later of its due time and one cycle after the previous
track-2 beat was accepted, because track 2 can deliver more than two bits per cycle. Within the
read-length limit of the architecture manual and at offsets up to +5x10^-4, a track-2 beat appears at most
10 cycles after its due time. With the sink ready, no LLR of either track has a latency above
``LATENCY + 10``, which is 600 cycles at the default of 590.

Register map
------------

Registers are 32-bit words. Reserved bits read as zero and ignore writes. Access types: RW read-write, RO
read-only (writes have no effect and complete normally), W1C write one to clear, WC any write clears, W1S
write one to set.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x0000
     - ID
     - RO
     - 0x414C5301
     - block identifier
   * - 0x0004
     - CTRL
     - RW, W1S
     - 0
     - [0] LMS_EN, [1] LMS_KD (1 known-data, 0 decision-directed), [2] SWAP (W1S, reads 0), [3] CAP_ARM
       (W1S, reads 0)
   * - 0x0008
     - STATUS
     - RO
     - 0x10
     - [0] T2_LOCK, [1] READ_ACTIVE, [2] ACTIVE_BANK, [3] SWAP_PENDING, [5:4] BANK0_STATE, [7:6]
       BANK1_STATE (0 free, 1 active, 2 draining), [8] CAP_BUSY, [9] CAP_DONE, [11:10] FRAME1, [13:12]
       FRAME2 (0 idle, 1 preamble, 2 sync, 3 data)
   * - 0x000C
     - STICKY
     - W1C
     - 0
     - [0] SAT1, [1] SAT2, [2] GAP, [3] MISS1, [4] MISS2, [5] TRUNC1, [6] TRUNC2, [7] LATE1, [8] LATE2,
       [9] OVERRUN, [10] OVFL1, [11] OVFL2, [12] UNDER1, [13] UNDER2, [14] LOCKLOSS
   * - 0x0010
     - LATENCY
     - RW
     - 590
     - [9:0] fixed latency in cycles, at most 590, so that no LLR has a latency above 600 cycles
   * - 0x0014
     - FRAME
     - RW
     - 0x12800040
     - [9:0] PRE_DET (64), [25:16] SYNC_WIN (640), [30:28] SYNC_TOL (1)
   * - 0x0018
     - SYNC1
     - RW
     - 0x1ACFFC1D
     - track-1 sync mark, bit 31 written first
   * - 0x001C
     - SYNC2
     - RW
     - 0x1ACFFC1D
     - track-2 sync mark
   * - 0x0020
     - DET
     - RW
     - 0x003F0408
     - [7:0] LLR_SCALE (8), [11:8] BM_SHIFT (4), [21:16] WARM_PEN (63), the start penalty of the
       warm-ups
   * - 0x0024
     - LOOP
     - RW
     - see fields
     - [3:0] ACQ_KP, [7:4] ACQ_KI, [11:8] TRK_KP, [15:12] TRK_KI, [25:16] ACQ_LEN in cycles, gains
       clamped into their ranges below
   * - 0x0028
     - PREEQ
     - RW
     - see fields
     - [7:0] P0, [15:8] P1, [23:16] P2, signed acquisition pre-equalizer taps
   * - 0x002C
     - LMS
     - RW
     - 10
     - [3:0] MU, the LMS step shift
   * - 0x0030
     - LOCK
     - RW
     - 0x0C280330
     - [7:0] LOCK_THR (48), [11:8] LOCK_DOWN (3), [21:16] LOCK_ON (40), [29:24] LOCK_OFF (12)
   * - 0x0034
     - GEAR
     - RW
     - see fields
     - [4:0] TRK_KI2, the slow-gear integral shift in units of 2^-32 bit per bit, clamped into its range
       below, [25:16] GEAR_LEN, the tracking errors of the fast gear, [28] FHOLD, the frequency hold of
       an acquisition interval that starts while T2_LOCK is set
   * - 0x0038
     - TONE
     - RW
     - 0x04100805
     - [0] EN, the preamble tone estimate, [2] XACQ, the crosstalk-free acquisition error, [13:8] THR
       (8), the smallest kicked estimate in 2^-6 bit, [20:16] LEN (16), the tone block in intake cycles,
       [27:24] CROSS (4), the weight of reader 1 in 2^-4
   * - 0x003C
     - BURST
     - RW
     - 0x40100381
     - [0] EN, the burst hold, [13:4] THR (56), the hold threshold on the decaying sum ``B`` of ``|et|``
       in units of 16, [23:16] LEN (16), the cycles held after the last tracking cycle whose ``B`` exceeds
       16 THR, [31:24] MAX (64), the bound of a hold in units of 4 intake cycles, one cycle when MAX is zero
   * - 0x0040, 0x0044
     - SATCNT1, SATCNT2
     - WC
     - 0
     - [15:0] saturated samples per reader, saturating
   * - 0x0048, 0x004C
     - MISSCNT1, MISSCNT2
     - WC
     - 0
     - [15:0] sync misses per track, saturating. One cycle adds at most one track-1 miss and at most two
       track-2 misses, because a miss is followed by at least one preamble bit.
   * - 0x0050, 0x0054
     - DROPCNT1, DROPCNT2
     - WC
     - 0
     - [15:0] beats the sink never receives because of the overflow rule, saturating
   * - 0x0058, 0x005C
     - ENDCNT1, ENDCNT2
     - WC
     - 0
     - [15:0] sector ends that arrived while a held tlast beat waited, saturating
   * - 0x0060
     - CAPPOS
     - RO
     - 0
     - [5:0] STEP, read step number of capture step 0 modulo 64, rules below
   * - 0x0064
     - HOLDCNT
     - WC
     - 0
     - [15:0] burst holds of the track-2 loop, saturating
   * - 0x1000 to 0x1FFF
     - BANK0
     - RW
     - 0
     - coefficient bank 0, layout below
   * - 0x2000 to 0x2FFF
     - BANK1
     - RW
     - 0
     - coefficient bank 1
   * - 0x8000 to 0xFFFF
     - CAPTURE
     - RO, a write gets PSLVERR
     - not reset
     - capture SRAM, step ``i`` at 0x8000 + 8i (bits 31:0) and 0x8004 + 8i (bits 38:32), rules below

LOOP resets to 0x004B294D (ACQ_KP 13, ACQ_KI 4, TRK_KP 9, TRK_KI 2, ACQ_LEN 75) and PREEQ to
0x00004000 (P0 0, P1 64, P2 0). The configuration registers must not change during a read or while its
steps drain. Address bits 1:0 are ignored. Perceptron weights and biases read back sign-extended.

READ_ACTIVE is set while the read gate is high and while als_frm, either pass, the noise predictor or
als_out holds samples, steps or beats of a read. After a read it clears in the cycle after the later of two
events: the read's last step leaves pass 2, and its last beat that is not dropped is accepted at the port. A
read's samples reach als_frm 12 cycles after their intake cycle, so after a read shorter than 12 cycles
READ_ACTIVE is also clear from the fall of the gate until 12 cycles after its rise.

The sticky bits, the counters other than HOLDCNT and the framing states take their events in the cycles
below. A W1C or WC write that completes in that cycle leaves the event in the register (section Where
requests meet), and a read sees a sticky bit or count when its first access cycle comes later.
STATUS.FRAME1 and FRAME2 are read directly, so a read whose first access cycle is that cycle sees the new
state. Beats enter the output buffer as the architecture manual gives (section Output).

.. list-table::
   :header-rows: 1

   * - field
     - event
     - cycle
   * - SAT1, SAT2, SATCNT1, SATCNT2
     - saturated sample taken in intake cycle ``c`` of a read
     - ``c + 2``
   * - GAP
     - ``adc_valid_i`` low in intake cycle ``c`` of a read
     - ``c + 2``
   * - MISS1, MISS2, MISSCNT1, MISSCNT2
     - sync window ended without a match by the decision on a sample of intake cycle ``c``
     - ``c + 15``
   * - TRUNC1, TRUNC2, OVERRUN
     - read whose last intake cycle, or whose overrunning intake cycle, is ``c``
     - ``c + 15``
   * - UNDER1, UNDER2
     - underrun of a bit decided by a sample of intake cycle ``c``
     - ``c + 16``
   * - LOCKLOSS
     - track-2 mark found unlocked by the decision on a sample of intake cycle ``c``
     - ``c + 16``
   * - LATE1, LATE2
     - late beat entering the output buffer in cycle ``e``, also a held tlast beat
     - ``e + 1``
   * - OVFL1, OVFL2, DROPCNT1, DROPCNT2
     - beat dropped in cycle ``e``, in which it would have entered the output buffer
     - ``e + 1``
   * - ENDCNT1, ENDCNT2
     - sector end reaching the output buffer in cycle ``e`` while a tlast beat is held
     - ``e + 1``
   * - STATUS.FRAME1, FRAME2
     - framing move by the decision on a sample of intake cycle ``c``, to preamble at a read's first
       intake cycle ``c``, and to idle after a read's last or overrunning intake cycle ``c``
     - ``c + 16``

Each loop gain field holds only the range in which the second-order track-2 loop is stable. A write
stores a gain outside its range as the nearer end of the range, and the field reads back the stored value.

.. list-table::
   :header-rows: 1

   * - field
     - range
     - reset
   * - ACQ_KP
     - 12 to 13
     - 13
   * - ACQ_KI
     - 0 to 5
     - 4
   * - TRK_KP
     - 9 to 10
     - 9
   * - TRK_KI
     - 1 to 3
     - 2
   * - TRK_KI2
     - 0 to 10
     - 5

A larger integral shift, or an integral shift at its limit with a smaller proportional shift, leaves the
loop too weakly damped. With TRK_KP 9, TRK_KI 4 gives a steady RMS phase error of 0.07 bit and TRK_KI 6
never settles, and with TRK_KI 3, TRK_KP 8 gives 0.066 bit. TRK_KI2 11 with TRK_KP 10 lets the phase
error pass 0.1 bit in the slow gear of a data field, and with TRK_KP 11 the phase error still passes 0.1
bit late in a read. With every gain at 15 the loop slipped 630 times in two sectors, which breaks the
order of the delivered bits. At the other end, TRK_KI 0 with every other field at its smallest value
locked two of 24 reads only after 716 and 1,088 bits.

Within the ranges the loop locks within 400 preamble bits with a steady RMS phase error of at most 0.04
bit at plus or minus 5x10^-4 on the default test channel in these settings (``make loop-gains``): every
field at its largest value, each field alone at its largest value, the integral fields at their largest
and the proportional fields at their smallest values, every field at its smallest value, the first and
the third of these with ACQ_LEN 184, and the third with GEAR_LEN 0. The lock time also needs ACQ_LEN
within the bound of the architecture manual (section Acquisition intervals). With ACQ_LEN 1023 the phase
error passed 0.1 bit until about the end of the interval, up to bit 2,138 of a read. The loop gain grows with the
own-tap energy of the target and with the pre-equalizer taps, so the ranges hold for the default target
(about 1,700) and PREEQ. The slips keep their spacing of 64 track-1 bits with any loop word.

GEAR resets to 0x13FF0005 (TRK_KI2 5, GEAR_LEN 1023, FHOLD 1). This slow gear cuts the integrator error at
the end of a data field from 943 to 29 units RMS (``make loop-freq``) and the steady RMS phase error of
``make loop-lock`` from 0.0314 to 0.0270 bit with the tone estimate off. FHOLD is set because an
acquisition interval on a locked loop then keeps the frequency that the data field before it measured,
which cuts the integrator error at the end of a later preamble from 1,163 to 64 units RMS (architecture
manual, section Acquisition intervals). With the hold only the first preamble of a read and intervals after a loss
use the fast gear, and GEAR_LEN stays at 1023 for the first preamble (section Data without timing
information). TRK_KI2 equal to TRK_KI + 8 gives a single gear, which the range of TRK_KI2 allows for
TRK_KI up to 2. FHOLD 0 gives every interval the acquisition of the frequency, and GEAR_LEN and FHOLD take every value.

TONE resets to 0x04100805 (EN 1, XACQ 1, THR 8, LEN 16, CROSS 4), so the preamble tone estimate of the
architecture manual (section Preamble tone estimate) is on from reset. CROSS is the crosstalk of track 1 into reader 2 relative to the track-1 signal in
reader 1, in units of 2^-4. The reset value matches the default test channel, whose crosstalk is 0.25, and
CROSS must be written for other heads. LEN of zero, or LEN + 14 above ACQ_LEN, gives no estimate and no
hold.

BURST resets to 0x40100381 (EN 1, THR 56, LEN 16, MAX 64), so the burst hold of the architecture manual
(section Burst hold) is on from reset. The threshold lies between the largest decaying sum of the default
noise (50 in units of 16, on the lowest SNR of ``make ber``) and the sums under a reader-noise burst of
sigma 10 codes (65 and more). MAX of 64 (256 intake cycles) lets a hold outlast a burst of 320 samples
and its tail, and bounds the hold when the errors stay large for another reason. Every value of the fields
is accepted. Like the other configuration registers, BURST must not change during a read. A write during
a read takes effect in the cycle after its access phase, and each field is used as it then stands: a
lower MAX cuts a running hold that is already past the new bound in its next held cycle, a new LEN applies
from the next trigger, a new THR from the next tracking cycle, and with EN cleared no trigger is taken
while a running hold runs on to its end or its cut.
Acquisition errors are never held. A burst over a preamble can therefore take extra track-2 slips before
the mark, which then frames the data field as usual, but T2_LOCK can be clear at the mark, so LOCKLOSS is
set for a sector whose bits all arrive.

HOLDCNT counts each hold once, in cycle ``c + 17``, where ``c`` is the intake cycle of the tracking error
that starts the hold, the first error it drops, which falls due in cycle ``c + 16``. A trigger that extends
a running hold, including one in the cycle right after the hold's last cycle, is not counted. A write of any
value clears HOLDCNT in the last cycle of its access phase (the one with PREADY). A hold counted in that
same cycle is kept, so HOLDCNT reads 1 after the clear, and a hold counted earlier is not counted again.

T2_LOCK is the state of a lock detector on the track-2 tracking errors that the loop applies. Its count
runs from 0 to 63. Each applied tracking error ``e`` with ``|e| <= LOCK_THR`` adds one, up to 63, and each
other applied error and each error dropped by the burst hold takes LOCK_DOWN away, down to zero. T2_LOCK
is set when the count is at least LOCK_ON after an error, and cleared when it is at most LOCK_OFF and below
LOCK_ON. The count and T2_LOCK are cleared by reset and at the first intake cycle of a read, change only in
cycles that apply a tracking error or drop one in a burst hold, and hold after the read ends. Tracking errors of acquisition cycles are not applied, so for an interval from
cycle ``s`` to ``e - 1`` they hold from cycle ``s + 10`` to ``e + 15``. With EN of TONE set, the loop also
applies no acquisition error in cycles ``s + 10`` to ``s + LEN + 23`` while it forms the tone estimate,
and the count and T2_LOCK hold through those cycles as well.

With the defaults, T2_LOCK is first set after at least 40 errors, and from a full count it falls on the
17th consecutive error outside LOCK_THR, which covers 34 bits. On the default test channel at plus or
minus 5x10^-4 about 4% of the tracking errors lie outside 48. T2_LOCK must not fall once set on that
channel (``make lock``), and must fall within 256 bits of a half-bit phase step in a preamble after its
acquisition interval (``lock_loss_pos``, ``lock_loss_neg``). A loop that pulls back within a few tens of
bits may keep T2_LOCK set. A reader input without signal (constant samples) gives tracking errors of
zero, so this detector cannot see that kind of loss.

Bank layout
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - offset in bank
     - content
   * - 0x000 + 4 (12 f + i)
     - FIR coefficient ``i`` of filter ``f`` (0 F11, 1 F21, 2 F12, 3 F22), bits 9:0 signed, read
       sign-extended
   * - 0x100
     - own target: [7:0] g0, [15:8] g1, [23:16] f0, [31:24] f1, signed
   * - 0x104
     - cross target: [7:0] c0, [15:8] c1 (track 2 into y1), [23:16] d0, [31:24] d1 (track 1 into y2)
   * - 0x400 + 4 n, n < 368
     - perceptron weight ``n``, bits 7:0 signed
   * - 0xA00 + 4 n, n < 34
     - perceptron bias ``n``, bits 7:0 signed
   * - 0xB00
     - perceptron shifts: [3:0] LLR_SHIFT, [7:4] L1_SHIFT, [11:8] HID_SHIFT, [15:12] OUT_SHIFT

Every other offset in a bank window is unmapped. A write of a coefficient sets the top ten bits of its
LMS accumulator and clears the eight fraction bits.

After a swap the old bank reads as draining in STATUS until the first step of the new bank has left pass
2, or until the read gate has been low for 16 cycles and the pipeline up to pass 2 holds no step. It is
then free. While it drains, a write to it gets PSLVERR and a SWAP stays pending (SWAP_PENDING). Beats
still waiting in the output streams, for example behind a stalled sink, do not extend the drain, although
READ_ACTIVE stays set until als_out has delivered or dropped every beat.

Capture
~~~~~~~

The capture SRAM records 4,096 consecutive issued steps (``frm_step``) for firmware training. The capture
is idle after reset, then armed, filling and done. Steps are taken in issue order, lane 0 before lane 1 of
the same cycle, and every step type is recorded, slip, closing and padding steps included.

.. list-table::
   :header-rows: 1

   * - event
     - rule
   * - CTRL write with CAP_ARM set, completing in cycle ``q``, capture idle or done
     - the capture is armed from cycle ``q + 1``, CAP_DONE clears, and the old records can no longer be
       read. Steps reach the capture state one cycle after their issue, so a step issued in cycle ``q``
       is already seen by the armed capture.
   * - while armed, a step issued in cycle ``q`` or later with its track-1 data-bit-0 flag set (step
       record bit 10)
     - the step is capture step 0 and the capture is filling
   * - while filling, any step
     - the step is the next capture step, up to step 4,095
   * - while armed or filling, a step with the start-of-read flag (step record bit 7)
     - the step is not recorded and the capture is armed again, so step 0 is the next track-1 data bit 0
   * - step 4,095 issued in cycle ``r``
     - the capture is done from cycle ``r + 3``

Arming in the middle of a data field therefore starts the capture at data bit 0 of the next sector. A
capture holds the steps of one read only, because stamps and loop state do not carry over from one read to
the next. Issued steps are counted with the closing and padding steps of the read, so a read whose issued
steps end fewer than 4,096 steps after the capture's step 0 leaves the capture armed for the next read, and
the records of the short read are overwritten. A done capture can end in the closing step and up to 95
padding steps, which firmware tells apart by their type. Only reset ends an armed or filling
capture early.

Step ``i`` is stored in macro ``i mod 2`` at word ``i / 2`` (rounded down), so the two steps of one cycle,
which are consecutive, always go to different macros.

The steps of a read are numbered from 0 at its start-of-read step, and every issued step is counted. The
detector groups them into the 64-step windows of the architecture manual, so firmware that repeats pass 1
on the records must know where capture step 0 lies in its window. CAPPOS.STEP holds its read step number
modulo 64. Capture step ``i`` is then step ``(STEP + i) mod 64`` of its window, and a window starts at
every capture step with ``(STEP + i) mod 64 = 0``. CAPPOS is written when the capture takes its step 0,
reads 0 after reset and holds otherwise, so it belongs to the records whenever CAP_DONE is 1. A window of
the capture gives the detector's own pass-1 LLRs when its forward warm-up (the 32 steps before it) and its
backward warm-up (the 32 steps after it) are captured as well, with the target of each record's bank,
the BM_SHIFT of the read and WARM_PEN at 0. The capture records do not hold the early decisions from
which the detector starts its warm-ups, so with any other WARM_PEN the repeated LLRs can differ. Capture step 0 is never a read's first step, so window 0 of a read, which has
no forward warm-up, is never repeated from the records.

.. list-table::
   :header-rows: 1

   * - state
     - STATUS.CAP_BUSY
     - STATUS.CAP_DONE
     - capture window read
   * - idle (after reset)
     - 0
     - 0
     - PSLVERR
   * - armed, filling, and cycles ``r + 1`` and ``r + 2``
     - 1
     - 0
     - PSLVERR
   * - done (from cycle ``r + 3`` until the next arm)
     - 0
     - 1
     - record data

A read of the capture window returns data only if CAP_DONE is 1 in the read's setup cycle. Otherwise it
gets PSLVERR and reads zero. The SRAM contents are not reset, so no capture word can be read after reset
until a capture is done. Bits 31:7 of the word at 0x8004 + 8i read as zero.

Capture record
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 7:0
     - y1 sample of the step
   * - 15:8
     - y2 sample of the step
   * - 16, 17
     - track-1 known bit and its valid flag
   * - 18, 19
     - track-2 known bit and its valid flag
   * - 23:20
     - phase bin
   * - 25:24
     - step type (0 normal, 1 track-2 slip, 2 track-1 slip, 3 padding)
   * - 26
     - bank bit
   * - 38:27
     - time stamp

APB timing and errors
~~~~~~~~~~~~~~~~~~~~~

Every access takes exactly one wait state, so PREADY is high in the second cycle of the access phase. Read
data and PSLVERR are sampled in the first cycle of the access phase and registered, and a write takes
effect in the second. The capture SRAM is read in the setup cycle instead, because its macros return a
word one cycle after its address, so ``paddr_i`` must be valid in the setup cycle, as APB4 requires.
PSLVERR is returned for an unmapped address, a write with any of ``pstrb_i`` low, a write to a bank that
is active or draining, a write to the capture window, and a capture read whose setup cycle finds CAP_DONE
at 0. Partial writes are refused
rather than merged because every register and bank word has fields that a byte lane would split. A write with an error has no effect, and a read with an error
returns zero. An access phase that the master holds through a reset is taken as a new access once the
release has been synchronized. It completes in the cycle after intake cycle 0 with the response above, so a
write without an error takes effect.

Where requests meet
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - APB write and LMS update on one coefficient
     - cannot meet, because APB writes only a free bank and LMS updates only a bank in use
   * - APB read and LMS update of one coefficient in one cycle
     - the read returns the value before the update
   * - APB write to the bank that a swap activates, in either cycle of its access phase
     - the write completes and the swap is applied at the next cycle at which its rule holds
   * - SWAP written while a swap is pending
     - no effect; one swap is pending at most
   * - CAP_ARM written while armed or filling, or in the two cycles after step 4,095 is issued
     - no effect on the capture
   * - CAP_ARM written while done
     - a new capture is armed and the old records can no longer be read
   * - APB read of CAPPOS while the capture is armed or filling
     - the order is free, and the read returns the value of the last or of the new step 0
   * - APB read of the capture window and a capture write
     - cannot meet, because a read is refused unless the capture is done
   * - W1C of a sticky bit in the cycle its event recurs
     - the bit stays set
   * - WC of a counter in the cycle it counts
     - the counter holds the count of that cycle afterwards

Step record
-----------

Steps pass from als_frm to the detector and on to als_out as 49-bit records. The low 31 bits travel with
the LLRs after a pass. The samples and the early decisions (bits 48:31) wait in the alignment FIFO and
join the record again on its way to pass 2, so both passes see the same early decisions.

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 1:0
     - type: 0 normal, 1 track-2 slip, 2 track-1 slip, 3 padding
   * - 5:2
     - phase bin
   * - 6
     - bank bit
   * - 7
     - first step of a read
   * - 8
     - last real step of a read
   * - 9, 10, 11
     - track-1 bit is a data bit, is data bit 0, is the sector's last (or last received) bit
   * - 12, 13, 14
     - the same for track 2
   * - 15, 16
     - track-1 known bit and valid flag
   * - 17, 18
     - track-2 known bit and valid flag
   * - 30:19
     - time stamp, the intake cycle of the step's track-1 lane modulo 4096
   * - 38:31
     - y1 sample used by the step, v1[k-1] = y1[k+4] of the architecture manual (zero on the first step of a read)
   * - 46:39
     - y2 sample
   * - 47
     - ED1, early decision ``A^[k+5]`` of the step's track-1 bit ``a[k]``, the slicer decision on
       ``y1[k+5]`` (1 for +1), 0 on the closing step
   * - 48
     - ED2, slicer decision on the step's own y2 sample, the early decision of its track-2 bit

Flags and early decisions of a track that the step does not advance are zero, and so are those of
padding steps. The Windows section of the architecture manual gives how the detector uses ED1 and ED2.

Unit boundaries
---------------

Signals between units carry the producing unit's prefix. Delays are exact and are counted in cycles from
the intake register of the samples concerned.

.. list-table::
   :header-rows: 1

   * - from, to
     - signals
     - meaning
   * - als_eq to als_itr
     - eq_x1, eq_x2 (2 x 7), eq_xrd, eq_xsor, eq_xbank
     - intake samples with absent ones zeroed, read flag, first cycle of a read, weight bank of the read
   * - als_itr to als_eq
     - itr_kind (2 x 2), itr_bin (2 x 4), itr_r1, itr_r2 (3 x 8), itr_rd, itr_sor
     - per track-1 lane: 0 normal, 1 track-2 slip then normal, 2 track-1 slip; interpolated samples in
       time order in lanes 0 up
   * - als_eq to als_frm
     - eq_y1 (2 x 8), eq_y2 (3 x 8), eq_kind, eq_bin, eq_rd, eq_sor_next, eq_bank
     - equalized samples ``y1[n]``, ``y1[n+1]`` and the cycle's track-2 samples in lanes 0 up, with the
       loop's kind and bin of track-1 bits ``n`` and ``n + 1``, ``ALS_FRONT_LAT`` after intake. als_frm
       delays the kinds and bins by the five samples of the equalizer delay. eq_sor_next is high in the
       cycle before the first cycle of a read reaches als_frm, which takes the read start from a register
       of its own.
   * - als_frm to als_eq
     - frm_dec1 (2), frm_dec1_vld
     - track-1 early decisions, ``ALS_FRM_DEC_LAT`` after the samples reach als_frm
   * - als_frm to als_eq
     - frm_lms_vld, frm_lms_e1, frm_lms_e2 (9 each), frm_lms_bank
     - LMS errors, ``ALS_FRM_LMS_LAT`` after the samples reach als_frm
   * - als_frm to als_itr
     - frm_ted_vld, frm_ted (11)
     - tracking timing error of track 2, ``ALS_FRM_TED_LAT`` after the samples reach als_frm
   * - als_frm to als_itr
     - frm_pre2
     - the track-2 framing entered preamble from data, or moved from preamble to sync after a miss, on a
       sample of the cycle, ``ALS_FRM_PRE_LAT`` (3) after the samples reach als_frm; als_itr starts an
       acquisition interval ``ALS_LOOP_ACQ_START`` (6) intake cycles after that of the samples
   * - als_frm to als_det
     - frm_step_vld (2), frm_step (2 x 49)
     - issued steps, lane 0 first, lane 1 valid only with lane 0
   * - als_det pass 1 to als_nnp, als_frm
     - det_vld (2), det_rec (2 x 31), det_llr1, det_llr2 (2 x 14)
     - steps leaving pass 1 in order with their LLRs
   * - als_frm to als_nnp
     - frm_al1_vld (2), frm_al1_y (2 x 18)
     - the samples and early decisions of the steps on det_vld, in the same cycle, as bits 48:31 of
       their records
   * - als_nnp to als_det pass 2
     - nnp_step_vld (2), nnp_step (2 x 49)
     - cleaned steps in step record format, lane 1 valid only with lane 0
   * - als_det pass 2 to als_out, als_csr
     - det2_vld (2), det2_rec (2 x 31), det2_llr1, det2_llr2 (2 x 14)
     - steps leaving pass 2 in order with their LLRs
   * - als_csr to units
     - configuration fields, both banks' targets, both banks' perceptron weights, biases and shifts
       (csr_nn0, csr_nn1 of 402 bytes, weight ``n`` in byte ``n`` and bias ``m`` in byte ``368 + m``;
       csr_nns0, csr_nns1 of 16 bits), the bank bit for new samples
     - 
   * - units to als_csr
     - event pulses and counts for the sticky bits and counters, framing states, lock
     - 
