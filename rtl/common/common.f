rtl/common/als_sync.v
rtl/common/als_rst_sync.v
rtl/common/als_ram_1r1w.v
rtl/common/als_ram_2r1w.v
rtl/common/als_ram_sp.v
