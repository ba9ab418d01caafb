# detailed routing threads of a queue run
set_thread_count [expr {min($::env(NUM_CORES), $::env(PHC_DRT_THREADS))}]
