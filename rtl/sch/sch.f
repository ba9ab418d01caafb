rtl/sch/phc_sch_queue.v
rtl/sch/phc_sch.v
