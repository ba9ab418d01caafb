# the queues stay modules, so that their pins can be timed in the scheduler
setattr -mod -set keep_hierarchy 1 phc_sch_rq* phc_sch_wq*
