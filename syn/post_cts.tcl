# Hold repair after the clock tree

# Finish hold repair past the default buffer share
# Every input port reaches its first flops with a minimum delay of 2% of the
# period, against a clock tree of about 400 ps at the slow corner, so the
# Large build needs more hold buffers than the flow's default share allows.
repair_timing -hold -hold_margin 0 -max_buffer_percent 60 -verbose
detailed_placement
check_placement -verbose
