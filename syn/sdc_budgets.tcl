# Port delays of syn/constraint.sdc for each layout unit, evaluated under yosys -c

# Units and their port bits, written by syn/check_budgets.py
source $::env(VY_BUDGET_PORTS)
foreach var {VY_TOP VY_DATA_ONLY} {
  unset -nocomplain ::env($var)
}

# Timing commands, on plain port and clock names
set timing_commands {
  proc create_clock {args} {
    set name ""
    set sources {}
    for {set i 0} {$i < [llength $args]} {incr i} {
      switch -- [lindex $args $i] {
        -name {set name [lindex $args [incr i]]}
        -period - -waveform {incr i}
        default {set sources [lindex $args $i]}
      }
    }
    if {$name eq ""} {
      set name [lindex $sources 0]
    }
    lappend ::vy_clocks $name
    lappend ::vy_clock_ports {*}$sources
  }

  proc get_clocks {names} {
    foreach name $names {
      if {$name ni $::vy_clocks} {
        error "no clock $name"
      }
    }
    return $names
  }

  # A bus name stands for its bits, as all_inputs gives them
  proc get_ports {args} {
    set quiet [expr {[lindex $args 0] eq "-quiet"}]
    set found {}
    foreach pattern [lrange $args $quiet end] {
      set matched {}
      foreach port [concat $::vy_inputs $::vy_outputs] {
        if {[string match $pattern $port] || [regsub {\[\d+\]$} $port ""] eq $pattern} {
          lappend matched $port
        }
      }
      if {$matched eq {} && !$quiet} {
        error "no port $pattern"
      }
      lappend found {*}$matched
    }
    return $found
  }

  proc all_inputs {args} {
    set ports {}
    foreach port $::vy_inputs {
      if {$args ne "-no_clocks" || $port ni $::vy_clock_ports} {
        lappend ports $port
      }
    }
    return $ports
  }

  proc all_outputs {} {
    return $::vy_outputs
  }

  proc get_full_name {port} {
    return $port
  }

  proc set_clock_latency {args} {}
  proc set_false_path {args} {}

  # Without -add_delay a delay replaces those of other clocks on the port, and sets
  # only the named minimum or maximum of its own clock (as OpenSTA does)
  proc vy_set_delay {dir args} {
    set bounds {}
    set add 0
    set clock ""
    set values {}
    for {set i 0} {$i < [llength $args]} {incr i} {
      set arg [lindex $args $i]
      switch -glob -- $arg {
        -clock {set clock [lindex $args [incr i]]}
        -max - -min {lappend bounds [string range $arg 1 end]}
        -add_delay {set add 1}
        -* {error "set_${dir}put_delay option $arg is not modelled"}
        default {lappend values $arg}
      }
    }
    if {[llength $values] != 2 || $clock eq ""} {
      error "set_${dir}put_delay $args is not modelled"
    }
    lassign $values delay ports
    get_clocks $clock
    if {$bounds eq {}} {
      set bounds {max min}
    }
    set own [expr {$dir eq "in" ? $::vy_inputs : $::vy_outputs}]
    foreach port $ports {
      if {$port ni $own} {
        error "set_${dir}put_delay on $port, which is no ${dir}put"
      }
      set key $dir,$port
      if {![info exists ::vy_delay($key)]} {
        set ::vy_delay($key) {}
      }
      if {!$add} {
        set ::vy_delay($key) [dict filter $::vy_delay($key) key $clock]
      }
      foreach bound $bounds {
        dict set ::vy_delay($key) $clock $bound $delay
      }
    }
  }

  proc set_input_delay {args} {
    vy_set_delay in {*}$args
  }

  proc set_output_delay {args} {
    vy_set_delay out {*}$args
  }
}

# One interpreter per unit, so that nothing carries over
foreach {unit module inputs outputs} $units {
  set ::env(DESIGN_NAME) $module
  set ::env(DESIGN_NICKNAME) $unit
  set sdc [interp create]
  $sdc eval [list set vy_inputs $inputs]
  $sdc eval [list set vy_outputs $outputs]
  $sdc eval {
    set vy_clocks {}
    set vy_clock_ports {}
    array set vy_delay {}
  }
  $sdc eval $timing_commands
  if {[catch {$sdc eval [list source $::env(VY_SDC)]} message]} {
    puts "VY_ERROR $unit [string map {\n { }} $message]"
    interp delete $sdc
    continue
  }
  puts "VY_PERIOD $unit [$sdc eval {set clk_period}]"
  puts "VY_BOARD $unit in [concat {*}[$sdc eval {set board_inputs}]]"
  puts "VY_BOARD $unit out [concat {*}[$sdc eval {set board_outputs}]]"
  foreach {dir ports} [list in $inputs out $outputs] {
    foreach port $ports {
      if {![$sdc eval [list info exists vy_delay($dir,$port)]]} {
        puts "VY_DELAY $unit $dir $port - - -"
        continue
      }
      dict for {clock bounds} [$sdc eval [list set vy_delay($dir,$port)]] {
        set max [expr {[dict exists $bounds max] ? [dict get $bounds max] : "-"}]
        set min [expr {[dict exists $bounds min] ? [dict get $bounds min] : "-"}]
        puts "VY_DELAY $unit $dir $port $clock $max $min"
      }
    }
  }
  interp delete $sdc
}
