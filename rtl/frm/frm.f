rtl/frm/als_frm_fifo.v
rtl/frm/als_frm_dfe.v
rtl/frm/als_frm_cross.v
rtl/frm/als_frm_ted.v
rtl/frm/als_frm_sync.v
rtl/frm/als_frm_kd.v
rtl/frm/als_frm_form.v
rtl/frm/als_frm_lms.v
rtl/frm/als_frm_step.v
rtl/frm/als_frm.v
