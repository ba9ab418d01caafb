rtl/fe/phc_fe_map.v
rtl/fe/phc_fe_slot_alloc.v
rtl/fe/phc_fe_burst.v
rtl/fe/phc_fe_wr.v
rtl/fe/phc_fe_rd.v
rtl/fe/phc_fe.v
