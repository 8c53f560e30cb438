[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DCHECK_progress -I@ROOT@/rtl/include als_det.v als_det_engine.v als_det_unit.v als_det_bm.v als_det_acs.v als_det_llr.v als_det_stepbuf.v als_ram_1r1w.v als_det_fv.sv --top als_det_fv
prep -top als_det_fv
async2sync
flatten
techmap
opt -fast
setundef -anyseq

[files]
@ROOT@/rtl/det/als_det.v
@ROOT@/rtl/det/als_det_engine.v
@ROOT@/rtl/det/als_det_unit.v
@ROOT@/rtl/det/als_det_bm.v
@ROOT@/rtl/det/als_det_acs.v
@ROOT@/rtl/det/als_det_llr.v
@ROOT@/rtl/det/als_det_stepbuf.v
@ROOT@/rtl/common/als_ram_1r1w.v
@ROOT@/dv/formal/open/als_det_fv.sv
