+incdir+rtl/include
rtl/nnp/als_nnp_tanh_table.v
rtl/nnp/als_nnp_tanh.v
rtl/nnp/als_nnp_csa.v
rtl/nnp/als_nnp_add.v
rtl/nnp/als_nnp_layer.v
rtl/nnp/als_nnp_window.v
rtl/nnp/als_nnp_lane.v
rtl/nnp/als_nnp.v
