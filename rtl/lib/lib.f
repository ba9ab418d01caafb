rtl/lib/phc_fifo.v
rtl/lib/phc_sync.v
rtl/lib/phc_rst_sync.v
rtl/lib/phc_ram_1r1w.v
