rtl/csr/als_csr_counter.v
rtl/csr/als_csr_cap.v
rtl/csr/als_csr.v
