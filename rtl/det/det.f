+incdir+rtl/include
rtl/det/als_det_bm.v
rtl/det/als_det_acs.v
rtl/det/als_det_llr.v
rtl/det/als_det_unit.v
rtl/det/als_det_engine.v
rtl/det/als_det_stepbuf.v
rtl/det/als_det.v
