[options]
mode cover
depth 48

[engines]
smtbmc bitwuzla

[script]
read_slang -DCHECK_reach -I@ROOT@/rtl/include als_itr_nco.v als_itr_nco_fv.sv --top als_itr_nco_fv
prep -top als_itr_nco_fv
async2sync

[files]
@ROOT@/rtl/itr/als_itr_nco.v
@ROOT@/dv/formal/als_itr_nco_fv.sv
