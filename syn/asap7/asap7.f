+incdir+rtl/include
rtl/lib/phc_fifo.v
rtl/lib/phc_sync.v
rtl/lib/phc_rst_sync.v
syn/asap7/phc_ram_1r1w.v
-f rtl/fe/fe.f
-f rtl/sch/sch.f
-f rtl/btt/btt.f
-f rtl/ref/ref.f
-f rtl/rrp/rrp.f
-f rtl/fpu/fpu.f
-f rtl/regs/regs.f
rtl/top/phc_top.v
