rtl/btt/phc_btt_timer.v
rtl/btt/phc_btt_chain.v
rtl/btt/phc_btt_bank.v
rtl/btt/phc_btt_group.v
rtl/btt/phc_btt.v
