[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I@ROOT@/rtl/include als_frm_fifo.v als_ram_1r1w.v als_frm_fifo_fv.sv --top als_frm_fifo_fv -G IN_LANES=3 -G BANKS=4 -G BANK_SEL_W=2 -G BANK_AW=1 -G BYPASS=1 -G HEAD_BOUND=1 -G PAIR_BOUND=1
prep -top als_frm_fifo_fv
async2sync

[files]
@ROOT@/rtl/frm/als_frm_fifo.v
@ROOT@/rtl/common/als_ram_1r1w.v
@ROOT@/dv/formal/als_frm_fifo_fv.sv
