+incdir+rtl/include
-f rtl/lib/lib.f
-f rtl/fe/fe.f
-f rtl/sch/sch.f
-f rtl/btt/btt.f
-f rtl/ref/ref.f
-f rtl/rrp/rrp.f
-f rtl/fpu/fpu.f
-f rtl/regs/regs.f
rtl/top/phc_top.v
