# =============================================================================
# hold_repair.tcl : hold cells beyond the limit of the clock tree repair
# =============================================================================

# Inputs with a minimum delay of 0 arrive before the clock tree reaches their
# registers, so nearly every input register needs delay cells. The repair of
# the clock tree stage stops at a fifth of the cell count, so hold is
# repaired again here without that limit and the new cells are placed.
repair_timing -hold -max_buffer_percent 100 -verbose

set_placement_padding -global \
  -left $::env(CELL_PAD_IN_SITES_DETAIL_PLACEMENT) \
  -right $::env(CELL_PAD_IN_SITES_DETAIL_PLACEMENT)
detailed_placement
check_placement -verbose
