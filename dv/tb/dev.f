+incdir+dv/tb
dv/tb/phc_dev_pkg.sv
dv/tb/phc_clkgen.sv
dv/tb/phc_dev_model.sv
dv/tb/phc_dev_pair_check.sv
