# =============================================================================
# cone.tcl : inputs in the combinational fan-in of each block output
# =============================================================================
#
# Run as: yosys -q -c syn/bound/cone.tcl, with CONE_TOP (the block), CONE_LIBS
# (the Liberty files of the RAM macros) and CONE_OUT (the list written) set in
# the environment. CONE_PORTS may name the outputs, and CONE_FLAGS takes -G
# options. Each line of CONE_OUT names an output and the inputs that reach it
# without passing a flop, a memory or a macro.

set top $::env(CONE_TOP)
set flags [expr {[info exists ::env(CONE_FLAGS)] ? $::env(CONE_FLAGS) : ""}]
set listing $::env(CONE_OUT).selection

# Macros as black boxes, and the paths stop at them
set macros {}
foreach lib $::env(CONE_LIBS) {
  yosys read_liberty -lib $lib
  lappend macros [file rootname [file tail $lib]]
}
if {[llength $macros] == 0} {
  error "cone.tcl: CONE_LIBS names no macro library"
}

yosys read_slang -D SYNTHESIS -f rtl/kin_top.f {*}$flags --top $top
yosys proc
yosys flatten
yosys opt_clean
yosys memory_collect

set flops {$dff $adff $aldff $dffsr $dffe $adffe $aldffe $dffsre $sdff $sdffe $sdffce}
set stop [join [concat $flops {$mem_v2} $macros] ,]

proc names {command} {
  yosys tee -q -o $::listing {*}$command
  set handle [open $::listing r]
  set found {}
  while {[gets $handle line] >= 0} {
    if {[regexp {/(\S+)$} $line -> name]} {
      lappend found $name
    }
  }
  close $handle
  return $found
}

if {[info exists ::env(CONE_PORTS)]} {
  set ports $::env(CONE_PORTS)
} else {
  set ports [names [list select -list $top/o:*]]
}
if {[llength $ports] == 0} {
  error "cone.tcl: $top has no output to trace"
}

set out [open $::env(CONE_OUT) w]
foreach port $ports {
  set inputs [names [list select -list $top/o:$port %ci*:-$stop $top/i:* %i]]
  puts $out "$port: [lsort $inputs]"
}
close $out
file delete $listing
