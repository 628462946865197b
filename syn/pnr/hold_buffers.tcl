# =============================================================================
# hold_buffers.tcl : all buffers for the repair, then the reset timing
# =============================================================================

# The repair prunes its buffers to a few sizes, which can leave out the hold
# buffers that config.mk lets this unit use. Pruning is turned off before the
# clock tree stage, whose repair adds most of the hold cells.
set_opt_config -disable_buffer_pruning 1

source [file join [file dirname [file normalize [info script]]] reset_timing.tcl]
