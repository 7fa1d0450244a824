# Hold repair after the clock tree

# Buffer every port path that misses hold
# The minimum port delays count from the ideal clock edge while every flop
# sees the edge after the tree, so each input that ends at a flop needs hold
# buffers. In units whose inputs mostly end at flops that is more than the
# flow's default share of new cells, so allow up to 60%. Reaching that cap
# only warns, so that the unit is still routed and its final report shows
# the hold slack that is left.
repair_timing -hold -hold_margin 0 -max_buffer_percent 60 -warn_on_max_buffer_count -verbose

# Legalize the new buffers
detailed_placement
check_placement -verbose
