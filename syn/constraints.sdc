# tsk_top timing, ASAP7 units (ps, fF)

set clock_period 2270
set input_delay_max 1000
set input_delay_min 100
set output_delay_max 1000
set output_delay_min 100

# Core clock, 440 MHz
create_clock -name clk_i -period $clock_period [get_ports clk_i]
set_clock_uncertainty 40 [get_clocks clk_i]

# Port budgets
set data_inputs [all_inputs -no_clocks]
set port_clock clk_i

# tsk_jettime_edge registers some 9,000 input bits straight from its ports, and its die is
# sized by its 20,000 pins. Its clock reached them 250 ps after clk_i at WC, so each bit
# needed about 185 ps of hold buffers, far more than hold repair may insert. In the unit they
# come from registers on the same clock tree, so here the ports are timed against a copy of
# the clock 150 ps late, about the 143 ps in which this top's tree reaches its registers at
# BC. With 130 ps the repair again ran out of buffers. tsk_xchg registers its 2,300 input
# bits straight from its ports too, its tree is 195 ps deep at WC, and it takes the same copy.
if {[current_design] in {tsk_jettime_edge tsk_xchg}} {
  create_clock -name clk_ports -period $clock_period
  set_clock_latency -source 150 [get_clocks clk_ports]
  set_clock_uncertainty 40 [get_clocks clk_ports]
  set port_clock clk_ports
}

set_input_delay -max $input_delay_max -clock $port_clock $data_inputs
set_input_delay -min $input_delay_min -clock $port_clock $data_inputs
set_output_delay -max $output_delay_max -clock $port_clock [all_outputs]
set_output_delay -min $output_delay_min -clock $port_clock [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 [all_outputs]

# The exchange streams run from a flop of one instance to a flop of its neighbour with no
# register between them. Each block keeps 500 ps of the cycle at its end of the path and the
# chip's wiring gets the rest.
set xchg_delay_max 1770
set xchg_inputs [get_ports -quiet {xchg_valid_i* xchg_sof_i* xchg_data_i*}]
set xchg_outputs [get_ports -quiet {xchg_valid_o* xchg_sof_o* xchg_data_o*}]
if {[llength $xchg_inputs] > 0} {
  set_input_delay -max $xchg_delay_max -clock $port_clock $xchg_inputs
  set_output_delay -max $xchg_delay_max -clock $port_clock $xchg_outputs
}

# At the top, rst_ni only clears the reset synchronizer, whose stages take care of the release.
# A unit laid out alone takes its reset from those stages, so there the release is timed.
if {[current_design] eq "tsk_top"} {
  set_false_path -from [get_ports rst_ni]
}
