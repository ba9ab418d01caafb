rtl/fpu/phc_fpu.v
