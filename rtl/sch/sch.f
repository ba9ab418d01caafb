rtl/sch/phc_sch_queue.v
rtl/sch/phc_sch_rq.v
rtl/sch/phc_sch_wq.v
rtl/sch/phc_sch.v
