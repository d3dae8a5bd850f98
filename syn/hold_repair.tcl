# Hold repair past the buffer limit

# The flow's repair after clock tree synthesis stops once its buffers reach a share of the
# block's cells. A small block whose ports drive many macro pins directly needs more than that
# share, so the remaining hold violations are repaired here and the buffers legalized.
repair_timing -hold -hold_margin 0 -max_buffer_percent 100
detailed_placement
check_placement -verbose
