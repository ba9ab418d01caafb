dv/checkers/phc_btt_chk.sv
dv/checkers/phc_fe_chk.sv
dv/checkers/phc_fpu_chk.sv
dv/checkers/phc_ref_chk.sv
dv/checkers/phc_regs_chk.sv
dv/checkers/phc_rrp_chk.sv
dv/checkers/phc_sch_chk.sv
dv/checkers/phc_rrp_order_chk.sv
dv/checkers/phc_fe_wr_chk.sv
dv/checkers/phc_sch_queue_chk.sv
dv/checkers/phc_fe_cov.sv
dv/checkers/phc_fpu_cov.sv
dv/checkers/phc_ref_cov.sv
dv/checkers/phc_rrp_cov.sv
dv/checkers/phc_sch_cov.sv
