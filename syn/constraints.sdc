set clk_period 1739
set clk_port [get_ports clk_i]

create_clock -name clk_i -period $clk_period $clk_port

set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_name $port] ne "rst_ni"} {
    lappend data_inputs $port
  }
}

# the clock at the ports is ideal while the clock inside is propagated, so the minimum input
# delay carries an upstream clock tree insertion (about 100 ps) as well as clock-to-output
set_input_delay -max 350 -clock clk_i $data_inputs
set_input_delay -min 150 -clock clk_i $data_inputs
set_output_delay -max 350 -clock clk_i [all_outputs]
set_output_delay -min -50 -clock clk_i [all_outputs]

# rst_ni is asynchronous and its release is synchronised inside the block, so no path from the
# port is timed
set reset_port [get_ports -quiet rst_ni]
if {[llength $reset_port]} {
  set_false_path -from $reset_port
}
