+incdir+rtl/include
rtl/eq/als_eq_intake.v
rtl/eq/als_eq_fir.v
rtl/eq/als_eq_coef.v
rtl/eq/als_eq_lms.v
rtl/eq/als_eq_te.v
rtl/eq/als_eq.v
