[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I@INC@ als_out_stream.v als_ram_1r1w.v als_ram_2r1w.v als_out_stream_fv.sv --top als_out_stream_fv -G DEPTH=4 -G TAG_W=4
prep -top als_out_stream_fv
async2sync

[files]
@INC@/als_defs.vh
@ROOT@/rtl/out/als_out_stream.v
@ROOT@/rtl/common/als_ram_1r1w.v
@ROOT@/rtl/common/als_ram_2r1w.v
@ROOT@/dv/formal/als_out_stream_fv.sv
