[options]
mode prove


[engines]
abc pdr

[script]
read_slang -DCHECK_window -I@ROOT@/rtl/include als_eq.v als_eq_intake.v als_eq_fir.v als_eq_coef.v als_eq_lms.v als_eq_te.v als_eq_lms_fv.sv --top als_eq_lms_fv
prep -top als_eq_lms_fv
async2sync

[files]
@ROOT@/rtl/eq/als_eq.v
@ROOT@/rtl/eq/als_eq_intake.v
@ROOT@/rtl/eq/als_eq_fir.v
@ROOT@/rtl/eq/als_eq_coef.v
@ROOT@/rtl/eq/als_eq_lms.v
@ROOT@/rtl/eq/als_eq_te.v
@ROOT@/dv/formal/als_eq_lms_fv.sv
