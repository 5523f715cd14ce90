# =============================================================================
# elab.tcl : Yosys elaboration and structural checks of one build
# =============================================================================
#
# Run as: yosys -c scripts/elab.tcl, with KIN_FILELIST, KIN_TOP, KIN_FLAGS,
# KIN_LIBS and KIN_RTLIL set in the environment. KIN_KEEP may name modules
# that stay out of the flattened top and are checked once for each set of
# parameter values, each as MODULE:PARAMETER,... with the module's own
# parameters (its local parameters are derived from them).

set top $::env(KIN_TOP)
set keep [expr {[info exists ::env(KIN_KEEP)] ? $::env(KIN_KEEP) : ""}]

# Flip-flop cells, the only cells a combinational path may not cross
set flops {$dff $adff $aldff $dffsr $dffe $adffe $aldffe $dffsre $sdff $sdffe $sdffce}

# Macros as black boxes
foreach lib $::env(KIN_LIBS) {
  yosys read_liberty -lib $lib
}

# -----------------------------------------------------------------------------
# Read
# -----------------------------------------------------------------------------
# A kept module is read once on its own, and the top is read with it as a
# black box, because the frontend otherwise elaborates one copy per instance.
set slang_args [list -D SYNTHESIS -f $::env(KIN_FILELIST)]
set define_args $slang_args
foreach flag $::env(KIN_FLAGS) {
  lappend slang_args $flag
  if {[string match -D* $flag]} {
    lappend define_args $flag
  }
}

set top_args [list --top $top]
set keep_parameters {}
foreach entry $keep {
  lassign [split $entry :] module names
  dict set keep_parameters $module [split $names ,]
  lappend top_args --blackboxed-module $module
}
yosys read_slang {*}$slang_args {*}$top_args

# The black-box cells carry the kept module's parameters. Cells with the same
# values share one elaboration of the module under a name of its own, so that
# every kind of a repeated module is read once.
proc rtlil_value {value} {
  if {[regexp {^(\d+)'([01]+)$} $value -> width bits]} {
    return "${width}'b$bits"
  }
  if {[regexp {^-?\d+$} $value]} {
    return $value
  }
  error "parameter value $value cannot be passed to the frontend"
}

set kept {}
dict for {module own_parameters} $keep_parameters {
  set kind_selection {}
  set kind_unset {}
  set kind_cells {}
  set dump [file rootname $::env(KIN_RTLIL)].$module.cells
  yosys tee -q -o $dump dump t:$module
  set handle [open $dump r]
  set values {}
  set connected {}
  set cell ""
  while {[gets $handle line] >= 0} {
    if {[regexp {^\s*cell\s+\S+\s+(\S+)} $line -> cell]} {
      dict set values $cell {}
      dict set connected $cell {}
    } elseif {[regexp {^\s*parameter\s+\\(\S+)\s+(.*)$} $line -> name value]} {
      dict lappend values $cell [list $name $value]
    } elseif {[regexp {^\s*connect\s+\\(\S+)\s} $line -> port]} {
      dict lappend connected $cell $port
    }
  }
  close $handle
  file delete $dump
  if {[dict size $values] == 0} {
    continue
  }
  yosys delete =$module

  # Each kind is read apart from the top, whose size would slow the frontend's
  # own passes, and then copied in
  set kinds [lsort -unique [dict values $values]]
  yosys design -stash kin_elab_top
  set kind 0
  foreach parameters $kinds {
    set overrides {}
    set selection [list t:$module]
    set unset {}
    foreach pair $parameters {
      lassign $pair name value
      lappend unset -unset $name
      if {$name in $own_parameters} {
        lappend overrides -G "$name=[rtlil_value $value]"
        lappend selection r:$name=[rtlil_value $value] %i
      }
    }
    if {[llength $overrides] != 2 * [llength $own_parameters]} {
      error "cells of $module do not carry every parameter of $own_parameters"
    }
    set cells {}
    dict for {cell cell_parameters} $values {
      if {$cell_parameters eq $parameters} {
        lappend cells $cell
      }
    }
    dict set kind_selection $kind $selection
    dict set kind_unset $kind $unset
    dict set kind_cells $kind $cells
    yosys design -reset
    yosys read_slang {*}$define_args --top $module {*}$overrides
    yosys rename $module ${module}__kind$kind
    yosys design -stash ${module}__kind$kind
    incr kind
  }
  yosys design -load kin_elab_top

  # Cells of each kind are selected by their parameter values
  for {set kind 0} {$kind < [llength $kinds]} {incr kind} {
    set name ${module}__kind$kind
    set selection [dict get $kind_selection $kind]
    set cells [dict get $kind_cells $kind]
    yosys design -copy-from $name $name
    yosys select -assert-count [llength $cells] {*}$selection
    yosys setparam -type $name {*}[dict get $kind_unset $kind] {*}$selection
    yosys log "kept $module as $name, [llength $cells] instances checked once"
    lappend kept $name

    # An open input of a black-box cell would be missed by check
    yosys tee -q -o $dump select -list $name/i:*
    set handle [open $dump r]
    set inputs {}
    while {[gets $handle line] >= 0} {
      if {[regexp {^[^/]+/(\S+)$} $line -> port]} {
        lappend inputs $port
      }
    }
    close $handle
    file delete $dump
    if {[llength $inputs] == 0} {
      error "no inputs of $name found"
    }
    foreach cell $cells {
      set ports [dict get $connected $cell]
      foreach port $inputs {
        if {[lsearch -exact $ports $port] < 0} {
          error "input $port of $cell ($name) is not connected"
        }
      }
    }
  }
}

yosys hierarchy -check -top $top
yosys proc
yosys opt_clean

# -----------------------------------------------------------------------------
# Checks of every module
# -----------------------------------------------------------------------------
# Latches
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr t:\$_DLATCH* t:\$_SR_*

# Combinational loops, multiple drivers, used signals without a driver. A loop
# through a kept module is found only if it has a path from an input to an
# output with no flip-flop on it, so such a path is refused.
yosys check -assert
foreach module $kept {
  yosys select -assert-none $module/i:* %co*:-[join $flops ,] $module/o:* %i
}

# The slang frontend drives an unassigned variable with a constant X, so a
# module-level connection from a constant with X bits is reported as undriven.
# Cell inputs are not scanned, because proc leaves X on don't-care mux legs.
yosys write_rtlil $::env(KIN_RTLIL)
# Every module line matches, so grep failing means the scan did not run
set lines [exec grep -E {^module |^  connect .*[0-9]+'[01xz]*x} $::env(KIN_RTLIL)]
set undriven 0
set module ""
foreach line [split $lines "\n"] {
  if {[regexp {^module\s+\\(\S+)} $line -> module]} {
    continue
  }
  if {[regexp {^  connect\s+\S+\s+(.*)$} $line -> source] &&
      [regexp {\d+'[01xz]*x} $source]} {
    yosys log "undriven in $module: $line"
    incr undriven
  }
}
if {$undriven > 0} {
  error "$undriven nets of $top are driven by X"
}

yosys stat -top $top
