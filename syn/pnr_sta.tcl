# Sign-off figures of a finished layout: slack per corner, unrouted nets and the
# constraints it is timed with
source $::env(SCRIPTS_DIR)/load.tcl
set sta_recovery_removal_checks_enabled 1
load_design 6_final.odb 6_final.sdc
set spef $::env(RESULTS_DIR)/6_final.spef
if {[file exists $spef]} {
  read_spef $spef
  puts "VY_PARASITICS spef"

  # Drivers without parasitics, leaving out those of a net with no load (an unused
  # input, the dummy loads of the clock tree)
  sta::redirect_string_begin
  report_parasitic_annotation -report_unannotated
  set annotation [sta::redirect_string_end]
  if {![regexp {Found (\d+) unannotated drivers?} $annotation]
      || ![regexp {Found (\d+) partially unannotated drivers?} $annotation]} {
    error "unparsed parasitic annotation report"
  }
  set unannotated {}
  foreach line [split $annotation \n] {
    set name [string trim $line]
    if {$line eq $name || $name eq ""} {
      continue
    }
    set driver [[ord::get_db_block] findBTerm $name]
    if {$driver eq "NULL"} {
      set driver [[ord::get_db_block] findITerm $name]
    }
    if {$driver eq "NULL"} {
      error "no driver $name in the layout"
    }
    set net [$driver getNet]
    if {$net eq "NULL"} {
      continue
    }
    set loads 0
    foreach term [$net getITerms] {
      if {[$term isInputSignal]} {
        incr loads
      }
    }
    foreach term [$net getBTerms] {
      if {[$term getIoType] eq "OUTPUT"} {
        incr loads
      }
    }
    if {$loads > 0} {
      lappend unannotated $name
    }
  }
  puts "VY_UNANNOTATED [llength $unannotated] [join $unannotated { }]"
} else {
  estimate_parasitics -placement
  puts "VY_PARASITICS placement"
}
set_propagated_clock [all_clocks]

# Clocks and modes as read from the layout's SDC
puts "VY_MODES [llength [sta::find_modes *]]"
puts "VY_CLOCKS [llength [all_clocks]]"
foreach clock [all_clocks] {
  set edges {}
  foreach edge [$clock waveform] {
    lappend edges [format %.3f [expr {$edge * 1e12}]]
  }
  set sources {}
  foreach pin [$clock sources] {
    lappend sources [get_full_name $pin]
  }
  puts [format "VY_CLOCK %s period %.3f waveform %s generated %d sources %s" \
    [get_name $clock] [expr {[$clock period] * 1e12}] [join $edges ,] \
    [$clock is_generated] [join [lsort $sources] ,]]
}

# Port delays as STA holds them. STA writes them back out one port to a line, and a
# stub interpreter reads that file, because no command returns the delays of a port.
proc vy_record_delay {direction args} {
  set clock ""
  set extremes {}
  set edges {}
  set words {}
  for {set i 0} {$i < [llength $args]} {incr i} {
    set word [lindex $args $i]
    switch -- $word {
      -clock {
        set clock [lindex $args [incr i]]
      }
      -reference_pin {
        incr i
      }
      -min - -max {
        lappend extremes [string range $word 1 end]
      }
      -rise - -fall {
        lappend edges [string range $word 1 end]
      }
      -clock_fall - -add_delay - -source_latency_included - -network_latency_included {}
      default {
        lappend words $word
      }
    }
  }
  if {[llength $words] != 2 || ![string is double -strict [lindex $words 0]]} {
    error "unparsed set_${direction}_delay $args"
  }

  # A delay without a clock times nothing
  if {$clock eq ""} {
    return
  }
  if {$extremes eq {}} {
    set extremes {min max}
  }
  if {$edges eq {}} {
    set edges {rise fall}
  }
  foreach port [lindex $words 1] {
    foreach extreme $extremes {
      foreach edge $edges {
        set ::vy_delays($direction,$port,$extreme,$edge) 1
      }
    }
  }
}

set written_sdc $::env(OBJECTS_DIR)/pnr_sta_ports.sdc
write_sdc -no_timestamp $written_sdc
set reader [interp create -safe]
$reader eval {
  proc unknown {args} {}
  proc get_ports {args} {return [lindex $args end]}
  proc get_clocks {args} {return [lindex $args end]}
}
interp alias $reader set_input_delay {} vy_record_delay input
interp alias $reader set_output_delay {} vy_record_delay output
set channel [open $written_sdc]
$reader eval [read $channel]
close $channel
interp delete $reader

proc vy_report_ports {label names} {
  puts "VY_$label [llength $names] [join $names { }]"
}
set inputs {}
foreach port [all_inputs] {
  if {[get_full_name $port] ne "clk_i"} {
    lappend inputs [get_full_name $port]
  }
}
set outputs {}
foreach port [all_outputs] {
  lappend outputs [get_full_name $port]
}
puts "VY_PORTS [llength $inputs] inputs [llength $outputs] outputs"
foreach direction {input output} ports [list $inputs $outputs] {
  foreach extreme {min max} {
    set missing {}
    foreach port $ports {
      if {![info exists vy_delays($direction,$port,$extreme,rise)]
          || ![info exists vy_delays($direction,$port,$extreme,fall)]} {
        lappend missing $port
      }
    }
    vy_report_ports [string toupper "no_${extreme}_${direction}_delay"] $missing
  }
}

# The lists of check_setup, one category at a time: missing input and output delays,
# unconstrained endpoints, registers without a clock or with several, combinational
# loops and generated clocks without a source
set categories {
  NO_INPUT_DELAY {1 0 0 0 0 0 0}
  NO_OUTPUT_DELAY {0 1 0 0 0 0 0}
  MULTIPLE_CLOCK {0 0 1 0 0 0 0}
  NO_CLOCK {0 0 0 1 0 0 0}
  UNCONSTRAINED_ENDPOINTS {0 0 0 0 1 0 0}
  LOOPS {0 0 0 0 0 1 0}
  GENERATED_CLOCKS {0 0 0 0 0 0 1}
}
foreach {label flags} $categories {
  set count 0
  set found {}
  foreach error [sta::check_timing_cmd {*}$flags] {
    if {![regexp {There (?:is|are) (\d+) } [lindex $error 0] -> number]} {
      error "unparsed check_setup message [lindex $error 0]"
    }
    incr count $number
    foreach item [lrange $error 1 end] {
      if {[regexp {^\S+$} $item] && ![string match -* $item]} {
        lappend found $item
      }
    }
  }
  puts "VY_SETUP_$label $count [join $found { }]"
}

# Recovery and removal of rst_ni at the flops' clear pins are the group asynchronous
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    puts "VY_CORNER $corner $check"
    report_checks -corner $corner -path_delay $delay -format slack_only -digits 3
    puts "VY_PATH $corner $check"
    report_checks -corner $corner -path_delay $delay -fields {fanout cap slew} -digits 1
  }
  foreach {check delay} {recovery max removal min} {
    puts "VY_CORNER $corner $check"
    report_checks -corner $corner -path_delay $delay -path_group asynchronous \
      -format slack_only -digits 3
    puts "VY_PATH $corner $check"
    report_checks -corner $corner -path_delay $delay -path_group asynchronous \
      -fields {fanout cap slew} -digits 1
  }
}

set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] == "POWER" || [$net getSigType] == "GROUND"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] == "NULL"} {
    incr unrouted
  }
}
puts "VY_UNROUTED $unrouted"
puts "VY_CELLS [llength [[ord::get_db_block] getInsts]]"

# A unit without a flop that clears asynchronously has no recovery or removal path
set async_flops 0
foreach inst [[ord::get_db_block] getInsts] {
  if {[string match "DFFASR*" [[$inst getMaster] getName]]} {
    incr async_flops
  }
}
puts "VY_ASYNC_FLOPS $async_flops"
puts "VY_DONE"
