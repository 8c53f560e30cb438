#ifndef ALS_REGS_H
#define ALS_REGS_H

/* register offsets from the block's APB base
   every write must set all four byte strobes: a partial write is refused with PSLVERR and has no effect */
#define ALS_ID 0x0000u
#define ALS_CTRL 0x0004u
#define ALS_STATUS 0x0008u
#define ALS_STICKY 0x000Cu
#define ALS_LATENCY 0x0010u
#define ALS_FRAME 0x0014u
#define ALS_SYNC1 0x0018u
#define ALS_SYNC2 0x001Cu
#define ALS_DET 0x0020u
#define ALS_LOOP 0x0024u
#define ALS_PREEQ 0x0028u
#define ALS_LMS 0x002Cu
#define ALS_LOCK 0x0030u
#define ALS_GEAR 0x0034u
#define ALS_TONE 0x0038u
#define ALS_BURST 0x003Cu
#define ALS_SATCNT1 0x0040u
#define ALS_SATCNT2 0x0044u
#define ALS_MISSCNT1 0x0048u
#define ALS_MISSCNT2 0x004Cu
#define ALS_DROPCNT1 0x0050u
#define ALS_DROPCNT2 0x0054u
#define ALS_ENDCNT1 0x0058u
#define ALS_ENDCNT2 0x005Cu
#define ALS_CAPPOS 0x0060u
#define ALS_HOLDCNT 0x0064u

/* reset values */
#define ALS_ID_VALUE 0x414C5301u
#define ALS_STATUS_RESET 0x00000010u
#define ALS_LATENCY_RESET 590u
#define ALS_FRAME_RESET 0x12800040u
#define ALS_SYNC_RESET 0x1ACFFC1Du
#define ALS_DET_RESET 0x003F0408u
#define ALS_LOOP_RESET 0x004B294Du
#define ALS_PREEQ_RESET 0x00004000u
#define ALS_LMS_RESET 10u
#define ALS_LOCK_RESET 0x0C280330u
#define ALS_GEAR_RESET 0x13FF0005u
#define ALS_TONE_RESET 0x04100805u
#define ALS_BURST_RESET 0x40100381u

/* CTRL */
#define ALS_CTRL_LMS_EN (1u << 0)
#define ALS_CTRL_LMS_KD (1u << 1)
#define ALS_CTRL_SWAP (1u << 2)
#define ALS_CTRL_CAP_ARM (1u << 3)

/* STATUS */
#define ALS_STATUS_T2_LOCK (1u << 0)
#define ALS_STATUS_READ_ACTIVE (1u << 1)
#define ALS_STATUS_ACTIVE_BANK (1u << 2)
#define ALS_STATUS_SWAP_PENDING (1u << 3)
#define ALS_STATUS_BANK0_SHIFT 4
#define ALS_STATUS_BANK1_SHIFT 6
#define ALS_STATUS_CAP_BUSY (1u << 8)
#define ALS_STATUS_CAP_DONE (1u << 9)
#define ALS_STATUS_FRAME1_SHIFT 10
#define ALS_STATUS_FRAME2_SHIFT 12
#define ALS_BANK_FREE 0u
#define ALS_BANK_ACTIVE 1u
#define ALS_BANK_DRAINING 2u

/* STICKY, write one to clear */
#define ALS_STICKY_SAT1 (1u << 0)
#define ALS_STICKY_SAT2 (1u << 1)
#define ALS_STICKY_GAP (1u << 2)
#define ALS_STICKY_MISS1 (1u << 3)
#define ALS_STICKY_MISS2 (1u << 4)
#define ALS_STICKY_TRUNC1 (1u << 5)
#define ALS_STICKY_TRUNC2 (1u << 6)
#define ALS_STICKY_LATE1 (1u << 7)
#define ALS_STICKY_LATE2 (1u << 8)
#define ALS_STICKY_OVERRUN (1u << 9)
#define ALS_STICKY_OVFL1 (1u << 10)
#define ALS_STICKY_OVFL2 (1u << 11)
#define ALS_STICKY_UNDER1 (1u << 12)
#define ALS_STICKY_UNDER2 (1u << 13)
#define ALS_STICKY_LOCKLOSS (1u << 14)

/* field helpers */
#define ALS_FRAME_VALUE(pre_det, sync_win, sync_tol) \
  (((pre_det) & 0x3FFu) | (((sync_win) & 0x3FFu) << 16) | (((sync_tol) & 0x7u) << 28))
#define ALS_DET_VALUE(llr_scale, bm_shift, warm_pen) \
  (((llr_scale) & 0xFFu) | (((bm_shift) & 0xFu) << 8) | (((warm_pen) & 0x3Fu) << 16))
#define ALS_LOOP_VALUE(acq_kp, acq_ki, trk_kp, trk_ki, acq_len)                        \
  (((acq_kp) & 0xFu) | (((acq_ki) & 0xFu) << 4) | (((trk_kp) & 0xFu) << 8) |         \
   (((trk_ki) & 0xFu) << 12) | (((acq_len) & 0x3FFu) << 16))
#define ALS_PREEQ_VALUE(p0, p1, p2) \
  (((p0) & 0xFFu) | (((p1) & 0xFFu) << 8) | (((p2) & 0xFFu) << 16))
#define ALS_LOCK_VALUE(thr, down, on, off) \
  (((thr) & 0xFFu) | (((down) & 0xFu) << 8) | (((on) & 0x3Fu) << 16) | (((off) & 0x3Fu) << 24))
#define ALS_GEAR_VALUE(trk_ki2, gear_len, fhold) \
  (((trk_ki2) & 0x1Fu) | (((gear_len) & 0x3FFu) << 16) | (((fhold) & 0x1u) << 28))

/* stable range of the loop gains, a written gain outside it is stored and read back at the nearer end */
#define ALS_LOOP_ACQ_KP_MIN 12u
#define ALS_LOOP_ACQ_KP_MAX 13u
#define ALS_LOOP_ACQ_KI_MAX 5u
#define ALS_LOOP_TRK_KP_MIN 9u
#define ALS_LOOP_TRK_KP_MAX 10u
#define ALS_LOOP_TRK_KI_MIN 1u
#define ALS_LOOP_TRK_KI_MAX 3u
#define ALS_GEAR_TRK_KI2_MAX 10u

#define ALS_TONE_EN (1u << 0)
#define ALS_TONE_XACQ (1u << 2)
#define ALS_TONE_VALUE(en, xacq, thr, len, cross)                                     \
  (((en) & 0x1u) | (((xacq) & 0x1u) << 2) | (((thr) & 0x3Fu) << 8) | (((len) & 0x1Fu) << 16) | \
   (((cross) & 0xFu) << 24))
#define ALS_BURST_EN (1u << 0)
#define ALS_BURST_VALUE(en, thr, len, max) \
  (((en) & 0x1u) | (((thr) & 0x3FFu) << 4) | (((len) & 0xFFu) << 16) | (((max) & 0xFFu) << 24))

/* coefficient banks */
#define ALS_BANK0 0x1000u
#define ALS_BANK1 0x2000u
#define ALS_BANK(b) ((b) ? ALS_BANK1 : ALS_BANK0)
#define ALS_FIR_F11 0
#define ALS_FIR_F21 1
#define ALS_FIR_F12 2
#define ALS_FIR_F22 3
#define ALS_FIR_TAPS 12
#define ALS_BANK_COEF(b, filter, tap) (ALS_BANK(b) + 4u * (ALS_FIR_TAPS * (filter) + (tap)))
#define ALS_BANK_TGT_OWN(b) (ALS_BANK(b) + 0x100u)
#define ALS_BANK_TGT_CROSS(b) (ALS_BANK(b) + 0x104u)
#define ALS_TGT_WORD(t0, t1, t2, t3) \
  (((t0) & 0xFFu) | (((t1) & 0xFFu) << 8) | (((t2) & 0xFFu) << 16) | (((t3) & 0xFFu) << 24))
#define ALS_NN_WEIGHTS 368
#define ALS_NN_BIASES 34
#define ALS_BANK_NN_WEIGHT(b, n) (ALS_BANK(b) + 0x400u + 4u * (n))
#define ALS_BANK_NN_BIAS(b, n) (ALS_BANK(b) + 0xA00u + 4u * (n))
#define ALS_BANK_NN_SHIFT(b) (ALS_BANK(b) + 0xB00u)
#define ALS_NN_SHIFT_VALUE(llr_shift, l1_shift, hid_shift, out_shift)                       \
  (((llr_shift) & 0xFu) | (((l1_shift) & 0xFu) << 4) | (((hid_shift) & 0xFu) << 8) |   \
   (((out_shift) & 0xFu) << 12))
#define ALS_NN_SHIFT_LLR(word) ((word) & 0xFu)
#define ALS_NN_SHIFT_L1(word) (((word) >> 4) & 0xFu)
#define ALS_NN_SHIFT_HID(word) (((word) >> 8) & 0xFu)
#define ALS_NN_SHIFT_OUT(word) (((word) >> 12) & 0xFu)

/* capture SRAM */
#define ALS_CAPTURE 0x8000u
#define ALS_CAPTURE_STEPS 4096
#define ALS_CAPTURE_LO(i) (ALS_CAPTURE + 8u * (i))
#define ALS_CAPTURE_HI(i) (ALS_CAPTURE + 8u * (i) + 4u)

/* capture record fields, from the words at ALS_CAPTURE_LO(i) and ALS_CAPTURE_HI(i)
   the window reads only while STATUS.CAP_DONE is set; any other read is refused with PSLVERR */
#define ALS_CAP_Y1(lo) ((lo) & 0xFFu)
#define ALS_CAP_Y2(lo) (((lo) >> 8) & 0xFFu)
#define ALS_CAP_KB1(lo) (((lo) >> 16) & 1u)
#define ALS_CAP_KV1(lo) (((lo) >> 17) & 1u)
#define ALS_CAP_KB2(lo) (((lo) >> 18) & 1u)
#define ALS_CAP_KV2(lo) (((lo) >> 19) & 1u)
#define ALS_CAP_BIN(lo) (((lo) >> 20) & 0xFu)
#define ALS_CAP_TYPE(lo) (((lo) >> 24) & 3u)
#define ALS_CAP_BANK(lo) (((lo) >> 26) & 1u)
#define ALS_CAP_STAMP(lo, hi) ((((lo) >> 27) & 0x1Fu) | (((hi) & 0x7Fu) << 5))
#define ALS_CAP_NORMAL 0u
#define ALS_CAP_SLIP2 1u
#define ALS_CAP_SLIP1 2u
#define ALS_CAP_PAD 3u

/* CAPPOS, valid while STATUS.CAP_DONE is set: capture step i is step (STEP + i) mod 64 of its detector
   window, a window starts at every i with (STEP + i) mod 64 == 0, and pass 1 warms up over the 32 steps
   on either side of it */
#define ALS_CAPPOS_STEP(word) ((word) & 0x3Fu)
#define ALS_WINDOW_STEPS 64u
#define ALS_WARMUP_STEPS 32u

#endif
