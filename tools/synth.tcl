# =============================================================================
# synth.tcl : gatesyn synthesis and timing reports for ASAP7
# =============================================================================

# =============================================================================
# Arguments
# =============================================================================
# Words come in "-name value" pairs, and -param and -macro may repeat
array set option {-threads 2 -param {} -macro {} -paths 1000 -units {} -effort medium -goal balanced -keep_units 0 -modules {}}
foreach {name value} $argv {
  if {$name in {-param -macro}} {
    lappend option($name) $value
  } else {
    set option($name) $value
  }
}
foreach name {-top -filelist -sdc -out -platform} {
  if {![info exists option($name)]} {
    error "synth.tcl: $name is missing"
  }
}
set out $option(-out)
set platform $option(-platform)
file mkdir $out

# File list, with nested -f lists read relative to the working folder
proc read_filelist {path} {
  set files {}
  set channel [open $path r]
  set words [regsub -all {//[^\n]*|#[^\n]*} [read $channel] ""]
  close $channel
  set pending ""
  foreach word $words {
    if {$pending eq "-f"} {
      set files [concat $files [read_filelist $word]]
      set pending ""
    } elseif {$word in {-f -F}} {
      set pending "-f"
    } else {
      lappend files $word
    }
  }
  return $files
}

# =============================================================================
# Libraries: slow corner, standard cells first for the ps time unit
# =============================================================================
set lib_dir $platform/lib/NLDM
set cell_libs {}
foreach group {AO INVBUF OA SEQ SIMPLE} {
  lappend cell_libs {*}[glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*]
}
# Macros named by -macro, or those of the acquisition engine
set macros $option(-macro)
if {$macros eq ""} {
  set macros {fakeram7_256x256 fakeram_256x64}
}
set macro_libs {}
foreach macro $macros {
  lappend macro_libs $lib_dir/$macro.lib
}
foreach lib [concat $cell_libs $macro_libs] {
  read_liberty $lib
}

read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach macro $macros {
  read_lef $platform/lef/$macro.lef
}
flow_source $platform/setRC.tcl

# Cells that the platform's own flow leaves out
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_tie_cells -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L}

# =============================================================================
# Design
# =============================================================================
set rtl_options [list -top $option(-top)]
foreach param $option(-param) {
  lappend rtl_options -parameter $param
}
read_rtl {*}$rtl_options {*}[read_filelist $option(-filelist)]

# Module borders kept only to name each cell by its instance path. Logic is
# still optimized across them.
if {$option(-keep_units)} {
  set_keep_hierarchy -all -across
}

# Modules named by -modules keep the ports of the text, and no logic crosses
# their borders, so that each can be proved alone against its RTL
set modules $option(-modules)
if {$modules ne ""} {
  set_keep_hierarchy -in_place $modules
}

set_reset_inputs rst_ni
set_design_rules -same_polarity -no_loops
set_thread_count $option(-threads)

read_sdc $option(-sdc)

# Inner stages guide eqcheck and leave the netlist as it is
synthesize -goal $option(-goal) -effort $option(-effort) -removed $out/removed.txt \
  -stages $out/stages

# =============================================================================
# Results
# =============================================================================
if {$option(-keep_units)} {
  write_netlist -flat -paths $out/netlist.v
} else {
  write_netlist $out/netlist.v
}
report_results > $out/results.txt
report_cell_usage -flat > $out/cells.txt

# Kept modules: a flat copy that names each cell by its unit, and the cells
# of each module
if {$modules ne ""} {
  write_netlist -flat -paths $out/netlist_flat.v
  report_cell_usage > $out/module_cells.txt
}
report_memories > $out/memories.txt
report_check_types > $out/design_rules.txt
report_estimate -path_count 4 > $out/estimate.txt

# Every timed endpoint, one line each
report_checks -path_count 1000000 -format end > $out/endpoints.txt

# Every failing path in full, or the worst one when all are met
if {[worst_slack] < 0} {
  report_checks -path_count $option(-paths) -slack_max 0 > $out/paths.txt
} else {
  report_checks -path_count 1 > $out/paths.txt
}

# Worst path into each unit, found by the instance prefix of its endpoints
set units $option(-units)
if {$units eq ""} {
  set found {}
  foreach cell [get_cells *] {
    set name [get_full_name $cell]
    set dot [string first . $name]
    if {$dot > 0} {
      dict set found [string range $name 0 [expr {$dot - 1}]] 1
    }
  }
  set units [lsort [dict keys $found]]
}
set data_pins [all_registers -data_pins]
set unit_file [open $out/unit_paths.txt w]
close $unit_file
foreach unit $units {
  set ends {}
  foreach pin $data_pins {
    set name [get_full_name $pin]
    set pattern [string map {[ \\[ ] \\]} $unit]
    if {[string match $pattern.* $name] || [string match $pattern/* $name]} {
      lappend ends $pin
    }
  }
  if {[llength $ends] > 0} {
    report_checks -path_count 1 -to $ends >> $out/unit_paths.txt
  }
}

# The summary finds a unit by the dotted prefix of the flat netlist, so the
# reports of a run with kept modules name the unit instances that way too
if {$modules ne ""} {
  foreach report {endpoints.txt paths.txt unit_paths.txt estimate.txt} {
    set channel [open $out/$report r]
    set text [read $channel]
    close $channel
    foreach unit $units {
      regsub -all -line "(^|\[ \t(\])$unit/" $text "\\1$unit." text
    }
    set channel [open $out/$report w]
    puts -nonewline $channel $text
    close $channel
  }
}
