dv/sva/als_csr_sva.sv
dv/sva/als_eq_sva.sv
dv/sva/als_itr_sva.sv
dv/sva/als_frm_sva.sv
dv/sva/als_det_sva.sv
dv/sva/als_out_sva.sv
dv/sva/als_nnp_sva.sv
dv/sva/als_cover.sv
dv/sva/als_fifo_props.sv
dv/sva/als_out_stream_props.sv
dv/sva/als_bank_props.sv
