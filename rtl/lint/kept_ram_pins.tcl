# =============================================================================
# kept_ram_pins.tcl : reset-free address and data cones of kept RAMs
# =============================================================================

# =============================================================================
# Arguments
# =============================================================================
# top, file list, then -G overrides
if {$argc < 2} {
  error "kept_ram_pins: top and file list are missing"
}
set top [lindex $argv 0]
set filelist [lindex $argv 1]
set overrides [lrange $argv 2 end]

# =============================================================================
# Kept macros
# =============================================================================
# A reset keeps the contents of the replica RAM and of the code store, as the
# Reset sections of both interface specifications state. The specifications
# keep no other RAM across a reset, and the front end holds no macro.
set kept {
  bba_top     {fakeram_256x64   *.u_replica_ram.*}
  bba_trk_top {fakeram7_256x256 u_code_store.u_store_ram.*}
}
if {![dict exists $kept $top]} {
  error "kept_ram_pins: no kept macro is listed for $top"
}
lassign [dict get $kept $top] type pattern
set pins {addr_in wd_in}
set models {
  rtl/models/fakeram_256x64.sv rtl/models/fakeram7_256x256.sv
  rtl/models/fakeregfile_64x64.sv rtl/models/fakeregfile_128x64.sv
}

# =============================================================================
# Elaboration
# =============================================================================
yosys read_verilog -sv -lib {*}$models
yosys read_slang --top $top -f $filelist {*}$overrides
yosys hierarchy -top $top
yosys flatten
yosys memory
yosys opt_clean

# Asynchronously cleared or set flops and latches
yosys select -set async {t:$adff*} {t:$aldff*} {t:$dffsr*} {t:$adlatch} {t:$dlatchsr} {t:$sr}

proc listed {selection} {
  set names {}
  foreach line [split [yosys tee -q -s result.string select -list {*}$selection] "\n"] {
    if {[regexp {^[^/\s]+/(\S+)$} $line -> name]} {
      lappend names [regsub {^\$driver\$} $name ""]
    }
  }
  return [lsort -unique $names]
}

# =============================================================================
# Cones
# =============================================================================
yosys select -set macro t:$type n:$pattern %i
set found [listed @macro]
if {[llength $found] != 1} {
  error "kept_ram_pins: $top: [llength $found] instances of $type match $pattern"
}
set macro [lindex $found 0]

# Word-level cone first, then the same cone again bit by bit, because a
# word-level wire joins bits that come from different flops.
yosys select -set coarse @macro %ci1:+$type\[[join $pins ,]\] %cie* @macro %d
yosys select -set before w:*
yosys techmap @coarse
yosys select -set fresh w:* @before %d
yosys splitnets @coarse @fresh
yosys opt_clean
yosys select -set macro t:$type n:$pattern %i

# Cones stop at flops, macros and ports
set failures 0
foreach pin $pins {
  if {[llength [listed "@macro %ci1:+$type\[$pin\]"]] == 0} {
    error "kept_ram_pins: $top: no net on $macro $pin"
  }
  yosys select -set cone @macro %ci1:+$type\[$pin\] %cie* @macro %d
  yosys select -set drivers @cone %ci1 @cone %d
  foreach name [listed "@drivers @async %i @cone w:rst_ni %i %u"] {
    puts "kept_ram_pins: $top $pin: $name"
    incr failures
  }
}

if {$failures > 0} {
  error "kept_ram_pins: $top: $failures reset sources reach $macro"
}
puts "kept_ram_pins: $top: no asynchronous reset reaches [join $pins { or }] of $macro"
