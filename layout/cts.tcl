# Port delays move from the virtual clock to the clock pins of two of this unit's flip-flops, so
# that every corner times its ports against its own tree. An input's maximum and an output's
# minimum delay count from the flip-flop that the tree reaches last, the other two from the one
# it reaches first, as a neighbour's tree can reach its registers at either end. RAM macros are
# passed over, because the tree may reach their clock pins at another depth than the flip-flops
# that the ports of a neighbour meet.
proc move_ports_to_tree {sdc_file} {
  set block [ord::get_db_block]
  set soonest ""
  set latest ""
  foreach pin [all_registers -clock clk -clock_pins] {
    set instance [$block findInst [get_full_name [get_property $pin instance]]]
    if {[[$instance getMaster] isBlock]} {
      continue
    }
    set early [get_property $pin arrival_min_rise]
    set late [get_property $pin arrival_max_rise]
    if {$soonest eq "" || $early < $soonest_time} {
      set soonest $pin
      set soonest_time $early
    }
    if {$latest eq "" || $late > $latest_time} {
      set latest $pin
      set latest_time $late
    }
  }
  if {$soonest eq ""} {
    puts "ports: no flip-flop on clk, port delays stay on clk_ports"
    return
  }
  set reference [dict create \
    early "\[get_pins {[get_full_name $soonest]}\]" \
    late "\[get_pins {[get_full_name $latest]}\]"]

  # the delays as the constraints hold them now
  write_sdc -no_timestamp $sdc_file
  set channel [open $sdc_file r]
  set lines [split [read $channel] "\n"]
  close $channel

  set commands {}
  foreach line $lines {
    if {![string match "set_*_delay *clk_ports*" $line]} {
      continue
    }
    if {![regexp {^set_(input|output)_delay (\S+) -clock \[get_clocks \{clk_ports\}\] (.*)-(min|max) -add_delay (\[get_ports .*\])$} \
        $line -> kind value options bound ports]} {
      error "ports: a port delay of an unknown form: $line"
    }
    if {($kind eq "input") == ($bound eq "max")} {
      set edge late
    } else {
      set edge early
    }
    lappend commands "set_${kind}_delay $value -clock \[get_clocks {clk}\]\
      -reference_pin [dict get $reference $edge] $options-$bound -add_delay $ports"
  }

  unset_input_delay -clock clk_ports [all_inputs -no_clocks]
  unset_output_delay -clock clk_ports [all_outputs]
  foreach command $commands {
    eval $command
  }
  puts "ports: [llength $commands] delays moved, soonest register [get_full_name $soonest],\
    latest [get_full_name $latest]"
}

move_ports_to_tree $::env(RESULTS_DIR)/4_1_ports.sdc

# the flow's own repair after the tree, which its settings skip so that it sees these delays
repair_timing_helper
detailed_placement

# The flow's own repair stops at a buffer count of a fifth of the cells, which the port paths
# of a wide unit exceed, so hold is repaired once more without that limit.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100
detailed_placement
check_placement -verbose
