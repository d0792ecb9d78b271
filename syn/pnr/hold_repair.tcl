# =============================================================================
# hold_repair.tcl : hold repair after clock tree synthesis, higher buffer cap
# =============================================================================

# Inputs with a zero minimum delay need more buffers than the default 20 %
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60 -verbose

detailed_placement
check_placement -verbose
