# =============================================================================
# cts_hold.tcl : repair after clock tree synthesis, larger hold buffer limit
# =============================================================================

# Taken in place of the flow's own repair step, which stops at 20% added
# buffers. Input ports that meet a flip-flop with no logic in between need
# about ten buffers each at the fast corner once the tree is built.
repair_timing_helper -max_buffer_percent 40

set_placement_padding -global \
  -left $::env(CELL_PAD_IN_SITES_DETAIL_PLACEMENT) \
  -right $::env(CELL_PAD_IN_SITES_DETAIL_PLACEMENT)
detailed_placement
check_placement -verbose
