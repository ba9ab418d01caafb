dv/tb/phc_regs_header.c
