rtl/top/als_top.v
