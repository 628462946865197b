# =============================================================================
# pdn_blocks.tcl : power grid of a unit that holds laid-out blocks
# =============================================================================

# The grid of every unit has its supply pins on M6 under the routing of M7,
# so the grid of a parent cannot reach them from above and the grid build
# stops. The supply pins of the blocks are therefore left out of the global
# connections. Each block keeps the grid of its own layout, which is not
# joined to this one.
set block_names {}
foreach inst [[ord::get_db_block] getInsts] {
  if {[[$inst getMaster] getType] eq "BLOCK"} {
    lappend block_names [$inst getName]
  }
}
set cells {.*}
if {[llength $block_names] > 0} {
  set cells "^(?!([join $block_names |])$).*"
}

# =============================================================================
# Global connections
# =============================================================================
add_global_connection -net {VDD} -inst_pattern $cells -pin_pattern {^VDD$} -power
add_global_connection -net {VSS} -inst_pattern $cells -pin_pattern {^VSS$} -ground
global_connect

set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# =============================================================================
# Standard cell grid
# =============================================================================
# The straps of the unit grid, which stop at the halo of each block
define_pdn_grid -name {top} -voltage_domains {CORE} -pins {M6}
add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {5.4} -offset {0.300}
add_pdn_stripe -grid {top} -layer {M6} -width {0.288} -spacing {0.096} -pitch {5.4} -offset {0.513}
add_pdn_connect -grid {top} -layers {M1 M2}
add_pdn_connect -grid {top} -layers {M2 M5}
add_pdn_connect -grid {top} -layers {M5 M6}

# =============================================================================
# Check
# =============================================================================
# A block whose supply pins joined the nets after all would be left without
# straps, so the run stops instead.
foreach name $block_names {
  foreach iterm [[[ord::get_db_block] findInst $name] getITerms] {
    if {[[$iterm getMTerm] getSigType] in {POWER GROUND} && [$iterm getNet] ne "NULL"} {
      utl::error FLW 4 "pdn_blocks: supply pin [[$iterm getMTerm] getName] of $name is connected"
    }
  }
}
