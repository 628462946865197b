# =============================================================================
# hold_repair.tcl : hold cells beyond the limit of the clock tree repair
# =============================================================================

# The minimum input delay credits only the clock tree of the smallest unit,
# so the input registers of a deeper tree still need delay cells. The repair
# of the clock tree stage stops at a fifth of the cell count, so hold is
# repaired again here without that limit and the new cells are placed.
repair_timing -hold -max_buffer_percent 100 -verbose

set_placement_padding -global \
  -left $::env(CELL_PAD_IN_SITES_DETAIL_PLACEMENT) \
  -right $::env(CELL_PAD_IN_SITES_DETAIL_PLACEMENT)
detailed_placement
check_placement -verbose
