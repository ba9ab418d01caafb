rtl/regs/phc_regs.v
