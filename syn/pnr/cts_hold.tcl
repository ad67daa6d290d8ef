# hold repair past the default buffer limit

# The flow's own repair stops at a buffer count of 20% of the cells, which
# left hold misses on the wide input buses of frs_dma_wr. The whole top has
# passed with this repeat in place, and it is kept.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
