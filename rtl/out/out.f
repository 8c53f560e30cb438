rtl/out/als_out_scale.v
rtl/out/als_out_pack.v
rtl/out/als_out_stream.v
rtl/out/als_out.v
