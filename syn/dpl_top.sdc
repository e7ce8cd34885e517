# Dipolog-ISP timing constraints (ASAP7 units: ps)

set clock_period 1876
create_clock -name aclk -period $clock_period [get_ports aclk]
set_clock_uncertainty 40 [get_clocks aclk]

# Interface budgets: the interconnect and the stream source own 60 % of the cycle
set in_max [expr {0.6 * $clock_period}]
set out_max [expr {0.6 * $clock_period}]
set io_min 20

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports aclk]]
set_input_delay -max $in_max -clock aclk $data_inputs
set_input_delay -min $io_min -clock aclk $data_inputs
set_output_delay -max $out_max -clock aclk [all_outputs]

# The reset comes from the system's reset synchronizer on aclk, so it arrives
# early in the cycle; the port readies are gated by it directly.
set_input_delay -max [expr {0.15 * $clock_period}] -clock aclk [get_ports aresetn]
set_output_delay -min $io_min -clock aclk [all_outputs]

set_load 2 [all_outputs]
