[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I@ROOT@/rtl/include als_csr.v als_csr_counter.v als_csr_cap.v als_ram_sp.v als_csr_fv.sv --top als_csr_fv
prep -top als_csr_fv
async2sync

[files]
@ROOT@/rtl/csr/als_csr.v
@ROOT@/rtl/csr/als_csr_counter.v
@ROOT@/rtl/csr/als_csr_cap.v
@ROOT@/rtl/common/als_ram_sp.v
@ROOT@/dv/formal/als_csr_fv.sv
