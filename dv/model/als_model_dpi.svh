`ifndef ALS_MODEL_DPI_SVH
`define ALS_MODEL_DPI_SVH

// fixed-size arrays pass as plain pointers, so det_run takes at most this many steps
`ifndef ALS_MDL_DET_MAX
`define ALS_MDL_DET_MAX 8192
`endif

// block model
import "DPI-C" function chandle als_mdl_create();
import "DPI-C" function void als_mdl_free(input chandle m);
import "DPI-C" function void als_mdl_reset(input chandle m);
import "DPI-C" function void als_mdl_cycle(input chandle m, input int adc_valid, input int r1_0, input int r1_1,
                                           input int r2_0, input int r2_1, input int read_gate);
import "DPI-C" function void als_mdl_apb_write(input chandle m, input int addr, input int unsigned data);
import "DPI-C" function int unsigned als_mdl_apb_read(input chandle m, input int addr, output int slverr);
import "DPI-C" function void als_mdl_kd_beat(input chandle m, input int track, input int data, input int first);
import "DPI-C" function void als_mdl_flush(input chandle m);
import "DPI-C" function int als_mdl_te_pop(input chandle m, output int te);
import "DPI-C" function int als_mdl_beat_pop(input chandle m, input int track, output int tdata, output int tkeep,
                                             output int tlast, output int due);
import "DPI-C" function int als_mdl_step_pop(input chandle m, output int rec_lo, output int rec_hi,
                                             output int llr1, output int llr2);
import "DPI-C" function int als_mdl_step1_pop(input chandle m, output int rec_lo, output int rec_hi,
                                              output int llr1, output int llr2);
import "DPI-C" function int als_mdl_tau_pop(input chandle m, output int tau);
import "DPI-C" function int als_mdl_te_pop_at(input chandle m, output int te, output int cycle);
import "DPI-C" function int als_mdl_beat_pop_at(input chandle m, input int track, output int tdata,
                                                output int tkeep, output int tlast, output int due,
                                                output int depart);
import "DPI-C" function int als_mdl_beat_pop_stamped(input chandle m, input int track, output int tdata,
                                                     output int tkeep, output int tlast, output int due,
                                                     output int depart, output int stamp0, output int stamp1);
import "DPI-C" function int unsigned als_mdl_apb_mask(input chandle m, input int addr);
import "DPI-C" function int als_mdl_apb_write_err(input chandle m, input int addr);
import "DPI-C" function int als_mdl_apb_write_strb(input chandle m, input int addr, input int unsigned data,
                                                   input int strobe);
import "DPI-C" function void als_mdl_apb_write_begin(input chandle m, input int addr);
import "DPI-C" function int als_mdl_apb_write_strb_err(input chandle m, input int addr, input int strobe);
import "DPI-C" function int als_mdl_cycle_count(input chandle m);
import "DPI-C" function int als_mdl_spread_max(input chandle m);
import "DPI-C" function int als_mdl_sticky(input chandle m);
import "DPI-C" function int als_mdl_read_ends(input chandle m, input int kind);
import "DPI-C" function int als_mdl_frame_state(input chandle m, input int track);
import "DPI-C" function int als_mdl_frame_cycles(input chandle m, input int track, input int kind,
                                                 output int first);
import "DPI-C" function int als_mdl_active_bank(input chandle m);
import "DPI-C" function int als_mdl_capture_built();

// detector pass alone
import "DPI-C" function void als_mdl_det_run(input int rec_lo[`ALS_MDL_DET_MAX], input int rec_hi[`ALS_MDL_DET_MAX],
                                             input int n, input int bm_shift, input int unsigned tgt_own,
                                             input int unsigned tgt_cross, output int llr1[`ALS_MDL_DET_MAX],
                                             output int llr2[`ALS_MDL_DET_MAX]);
import "DPI-C" function void als_mdl_det_run2(input int rec_lo[`ALS_MDL_DET_MAX], input int rec_hi[`ALS_MDL_DET_MAX],
                                              input int n, input int bm_shift, input int unsigned tgt0_own,
                                              input int unsigned tgt0_cross, input int unsigned tgt1_own,
                                              input int unsigned tgt1_cross, output int llr1[`ALS_MDL_DET_MAX],
                                              output int llr2[`ALS_MDL_DET_MAX]);
import "DPI-C" function chandle als_mdl_det_create();
import "DPI-C" function void als_mdl_det_free(input chandle d);
import "DPI-C" function void als_mdl_det_push(input chandle d, input int rec_lo, input int rec_hi);
import "DPI-C" function void als_mdl_det_warm(input chandle d, input int warm_pen);
import "DPI-C" function void als_mdl_det_finish(input chandle d, input int bm_shift, input int unsigned tgt0_own,
                                                input int unsigned tgt0_cross, input int unsigned tgt1_own,
                                                input int unsigned tgt1_cross);
import "DPI-C" function int als_mdl_det_get(input chandle d, input int index, output int llr1, output int llr2);
import "DPI-C" function int als_mdl_det_spread(input chandle d);
import "DPI-C" function int als_mdl_det_bm(input int rec_lo, input int rec_hi, input int bm_shift,
                                           input int unsigned tgt_own, input int unsigned tgt_cross,
                                           input int state, input int bit_a, input int bit_b);

// timing loop alone
import "DPI-C" function chandle als_mdl_itr_create();
import "DPI-C" function void als_mdl_itr_free(input chandle h);
import "DPI-C" function void als_mdl_itr_config(input chandle h, input int acq_kp, input int acq_ki,
                                                input int trk_kp, input int trk_ki, input int acq_len,
                                                input int unsigned preeq, input int unsigned lock);
import "DPI-C" function void als_mdl_itr_gear(input chandle h, input int unsigned gear);
import "DPI-C" function void als_mdl_itr_tone(input chandle h, input int unsigned tone);
import "DPI-C" function void als_mdl_itr_burst(input chandle h, input int unsigned burst);
import "DPI-C" function void als_mdl_itr_cycle(input chandle h, input int rd, input int x1_0, input int x1_1,
                                               input int x2_0, input int x2_1, input int ted_trk,
                                               input int ted_trk_vld, output int kind, output int bin,
                                               output int n, output int r1[3], output int r2[3],
                                               output int lock);
import "DPI-C" function void als_mdl_itr_pre2(input chandle h);
import "DPI-C" function int als_mdl_itr_tau(input chandle h);
import "DPI-C" function int als_mdl_itr_word(input chandle h);
import "DPI-C" function int als_mdl_itr_ted_acq(input chandle h);
import "DPI-C" function int als_mdl_itr_holds(input chandle h);
import "DPI-C" function int als_mdl_itr_held(input chandle h);

// arithmetic kernels
import "DPI-C" function int als_mdl_farrow(input int xm1, input int x0, input int xp1, input int xp2, input int mu);

`endif
