# =============================================================================
# pnr_modules.tcl : unit modules kept whole through the layout
# =============================================================================

# =============================================================================
# Module ports
# =============================================================================
# Set once, after the hierarchical netlist is linked. The design stores the
# setting, so every later step keeps to it.
set_opt_config -keep_module_ports 1
report_opt_config

# =============================================================================
# Logic behind unread unit outputs
# =============================================================================
# The floorplan step removes logic whose outputs nothing reads, also across
# module borders. A few unit outputs are read by no other unit, and without
# their drivers those units would no longer match their RTL modules. A trial
# of that step finds such logic, and the nets that its cells drive are marked
# dont_touch, which the step respects. These nets feed only that logic, so no
# other net loses its buffering.
proc leaf_cell_names {} {
  set names {}
  foreach inst [[ord::get_db_block] getInsts] {
    lappend names [$inst getName]
  }
  return [lsort $names]
}

set cells_before [leaf_cell_names]
begin_trial
eliminate_dead_logic
set cells_after [leaf_cell_names]
end_trial -undo

set block [ord::get_db_block]
set unread_cells 0
set kept_nets 0
foreach name $cells_before {
  if {[lsearch -sorted $cells_after $name] >= 0} {
    continue
  }
  incr unread_cells
  foreach iterm [[$block findInst $name] getITerms] {
    if {[$iterm isOutputSignal] && [$iterm getNet] ne "NULL"} {
      [$iterm getNet] setDoNotTouch 1
      incr kept_nets
    }
  }
}
puts "pnr_modules.tcl: $unread_cells cells behind unread unit outputs, $kept_nets nets kept"
