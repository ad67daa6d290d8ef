# hold repair past the default buffer limit

# Every input of a unit has a minimum delay of 0 against a clock tree of
# 100 ps and more, so wide input buses need more hold buffers than the
# flow's repair allows.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
