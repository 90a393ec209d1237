# Hold repair after CTS with a larger buffer cap than the flow's own step
repair_timing -setup_margin 0 -hold_margin 0 -repair_tns 100 -max_buffer_percent 60 -verbose
detailed_placement
check_placement -verbose
