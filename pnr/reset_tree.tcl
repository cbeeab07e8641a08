# =============================================================================
# reset_tree.tcl : reset tree timed from the clock tree step
# =============================================================================

# The SDC leaves out the synchronized reset until the net has its buffer tree.
# Placement has built that tree by now, so both exceptions are taken back here,
# ahead of the clock tree, and the repairs of this and every later step time
# its recovery and removal checks at both corners.
unset_path_exceptions -to [all_registers -async_pins]

set reset_sync [get_cells -quiet -hierarchical *u_reset_sync*]
if {[llength $reset_sync] > 0} {
  unset_path_exceptions -from $reset_sync
}

# Only the false path from rst_ni may remain
set check_file [file join $::env(OBJECTS_DIR) reset_tree_check.sdc]
write_sdc $check_file
set channel [open $check_file r]
set constraints [read $channel]
close $channel

set false_paths [regexp -all {set_false_path} $constraints]
set port_paths [regexp -all {set_false_path[\\\s]+-from \[get_ports \{?rst_ni\}?\]} $constraints]
if {$false_paths != 1 || $port_paths != 1} {
  error "reset_tree.tcl: $false_paths false paths remain, expected only the one from rst_ni"
}
puts "Reset tree timed: [llength [all_registers -async_pins]] asynchronous pins"
