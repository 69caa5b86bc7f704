set clk_period 1739
set clk_port [get_ports clk_i]

create_clock -name clk_i -period $clk_period $clk_port

# port delays are measured from the clock at one flip-flop of the unit (-reference_pin), because
# in the full design every port is driven or captured by a register on the same clock tree.
# before CTS that clock is ideal, after CTS it carries the propagated insertion delay at each
# corner, for min and max alike. a virtual clock with a fixed latency would fit one corner only
# (cza_cmd_frontend: 135-145 ps at WC, 76-81 ps at BC), and it would need -source latency,
# because the flow makes every clock propagated after CTS, which drops network latency.
set reference_pin ""
set flops {}
foreach cell [all_registers -edge_triggered] {
  # flip-flops only, the macros are a separate sink group in CTS
  if {[string match DFF* [get_property $cell ref_name]]} {
    lappend flops [list [get_full_name $cell] $cell]
  }
}
# the first by name, so that every stage of a run picks the same one, and one without a bus
# index if there is one, so that the name needs no escaping in the written SDC
set plain [lsearch -all -inline -index 0 -not -glob $flops {*\[*}]
if {[llength $plain]} {
  set flops $plain
}
if {[llength $flops]} {
  set reference_pin [get_pins -of_objects [lindex [lsort -index 0 $flops] 0 1] -filter "is_clock"]
}
# a unit without flip-flops (cza_cmd_decode) has no clock tree to match
set io_reference [list -clock clk_i]
if {$reference_pin ne ""} {
  lappend io_reference -reference_pin $reference_pin
}

set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_name $port] ne "rst_ni"} {
    lappend data_inputs $port
  }
}

# upstream clock-to-output and logic, and downstream logic and setup
set_input_delay -max 350 {*}$io_reference $data_inputs
set_output_delay -max 350 {*}$io_reference [all_outputs]

# the minimum delays are one hold budget that every unit shares, so that they compose where
# one unit drives another. each output is checked to hold for hold_budget after the clock at
# its unit's reference flip-flop, and each input may change as early as that budget less the
# clock skew between the reference flip-flops of two units. the hold times of the capturing
# flip-flops are checked in the capturing unit's own run, from its input delay
set hold_budget 20
set unit_skew 10
set input_hold [expr {$hold_budget - $unit_skew}]
# a unit without flip-flops sits inside a path between two clocked units and takes the
# driving unit's clock, so its inputs get the whole budget and the skew is charged once, at
# the capturing unit's inputs
if {$reference_pin eq ""} {
  set input_hold $hold_budget
}
set_input_delay -min $input_hold {*}$io_reference $data_inputs
set_output_delay -min [expr {-$hold_budget}] {*}$io_reference [all_outputs]

# rst_ni is the block's asynchronous reset, released through the synchroniser inside the block,
# so no path from the port is timed. a unit's rst_ni comes from that synchroniser's flip-flop,
# and its release to the unit's reset pins is left untimed by this exception
set reset_port [get_ports -quiet rst_ni]
if {[llength $reset_port]} {
  set_false_path -from $reset_port
}
