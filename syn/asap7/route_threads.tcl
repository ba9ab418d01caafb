set_thread_count $::env(PHC_ROUTE_THREADS)
