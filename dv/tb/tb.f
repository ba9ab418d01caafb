+incdir+dv/tb
dv/tb/phc_tb_if.sv
dv/tb/phc_tb_pkg.sv
dv/tb/phc_tb_top.sv
dv/tb/phc_tb_cov.sv
dv/tb/phc_phy_trace.sv
