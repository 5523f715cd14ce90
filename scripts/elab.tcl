# =============================================================================
# elab.tcl : Yosys elaboration and structural checks of one build
# =============================================================================
#
# Run as: yosys -c scripts/elab.tcl, with KIN_FILELIST, KIN_TOP, KIN_FLAGS,
# KIN_LIBS and KIN_RTLIL set in the environment.

set top $::env(KIN_TOP)

# Macros as black boxes
foreach lib $::env(KIN_LIBS) {
  yosys read_liberty -lib $lib
}

set slang_args [list -D SYNTHESIS -f $::env(KIN_FILELIST) --top $top]
foreach flag $::env(KIN_FLAGS) {
  lappend slang_args $flag
}
yosys read_slang {*}$slang_args

yosys hierarchy -check -top $top
yosys proc
yosys flatten
yosys opt_clean

# Latches
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr t:\$_DLATCH* t:\$_SR_*

# Combinational loops, multiple drivers, used signals without a driver
yosys check -assert

# The slang frontend drives an unassigned variable with a constant X, so a
# module-level connection from a constant with X bits is reported as undriven.
# Cell inputs are not scanned, because proc leaves X on don't-care mux legs.
yosys write_rtlil $::env(KIN_RTLIL)
set handle [open $::env(KIN_RTLIL) r]
set undriven 0
while {[gets $handle line] >= 0} {
  if {[regexp {^  connect\s+\S+\s+(.*)$} $line -> source] &&
      [regexp {\d+'[01xz]*x} $source]} {
    yosys log "undriven: $line"
    incr undriven
  }
}
close $handle
if {$undriven > 0} {
  error "$undriven nets of $top are driven by X"
}

yosys stat -top $top
