# the clock uncertainty applies to hold as well, so nearly every endpoint needs hold buffers and the
# repair is given a larger share of new buffers than the flow's own call allows
repair_timing -setup_margin 0 -hold_margin $::env(HOLD_SLACK_MARGIN) -repair_tns 100 \
  -max_buffer_percent $::env(PHC_HOLD_BUFFER_PERCENT) -verbose
detailed_placement
check_placement -verbose
