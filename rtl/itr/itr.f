rtl/itr/als_itr_loop.v
rtl/itr/als_itr_nco.v
rtl/itr/als_itr_farrow.v
rtl/itr/als_itr_ted.v
rtl/itr/als_itr_tone.v
rtl/itr/als_itr_burst.v
rtl/itr/als_itr.v
