# Port clock of each corner, run by laypnr after every step has loaded the design

# The flow loads the design with the libraries of one corner (CORNERS is empty) and this hook
# gives every corner of PNR_CORNERS a mode and scene of its own. A virtual clock has one latency
# per mode, so with one mode for both corners the port clock spans the BC and WC trees, and a
# path from port to port pays the difference at WC.
namespace eval pnr_ports {
  variable corners $::env(PNR_CORNERS)
}

proc pnr_ports::in_every_mode {script} {
  variable corners
  foreach corner $corners {
    set_mode $corner
    uplevel 1 $script
  }
  set_mode [lindex $corners 0]
}

proc pnr_ports::make_modes {} {
  variable corners

  # Per-corner libraries not yet read
  foreach corner $corners {
    foreach lib $::env(${corner}_LIB_FILES) {
      if {$lib ni $::env(LIB_FILES)} {
        read_liberty $lib
      }
    }
  }

  # One mode per corner, each with a copy of the constraints as loaded
  set sdc [file join $::env(OBJECTS_DIR) corner_modes.sdc]
  write_sdc $sdc
  foreach corner $corners {
    read_sdc -mode $corner $sdc
    define_scene $corner -mode $corner -liberty $::env(${corner}_LIB_FILES)
  }
  set_mode [lindex $corners 0]
}

# Constraint commands reach the mode of commands only. The steps set the clock propagated after
# the tree is built and after loading a routed design, so both commands are taken to every mode.
# A clock belongs to one mode, so each mode looks its clocks up again by name.
proc pnr_ports::in_every_mode_by_name {command objects} {
  set clock_names {}
  set others {}
  foreach object $objects {
    if {[string match *_p_Clock $object]} {
      lappend clock_names [get_full_name $object]
    } else {
      lappend others $object
    }
  }
  in_every_mode {
    set clocks [expr {[llength $clock_names] ? [get_clocks $clock_names] : {}}]
    $command [concat $clocks $others]
  }
}

proc pnr_ports::wrap_clock_commands {} {
  foreach command {set_propagated_clock unset_propagated_clock} {
    rename ::$command ::pnr_ports::single_mode_$command
    proc ::$command {objects} \
      "pnr_ports::in_every_mode_by_name ::pnr_ports::single_mode_$command \$objects"
  }
  rename ::clock_tree_synthesis ::pnr_ports::single_mode_clock_tree_synthesis
  proc ::clock_tree_synthesis {args} {
    pnr_ports::single_mode_clock_tree_synthesis {*}$args
    set_propagated_clock [get_clocks -filter "is_virtual == false"]
  }
}

if {[llength [get_modes]] == 1} {
  set ::env(CORNERS) $pnr_ports::corners
  pnr_ports::make_modes
  pnr_ports::wrap_clock_commands
}

# Port delays follow the tree of their own corner
pnr_ports::in_every_mode { align_virtual_clocks -follow }
