# Dipolog-ISP timing constraints (ASAP7 units: ps)

set clock_period 1876
create_clock -name aclk -period $clock_period [get_ports aclk]

# Port delays are budgets against the neighbours' registers, which the
# system's clock tree aligns with the registers inside this block. They refer
# to a virtual copy of aclk, which layout gives the tree's insertion delay as
# source latency, so the tree is neither charged to the outputs nor given to
# the inputs. Referred to the port's own edge, the tree's delay would come off
# every output budget and be padded onto every input path for hold.
create_clock -name aclk_ports -period $clock_period
set_clock_uncertainty 40 [all_clocks]

# Interface budgets: the interconnect and the stream source own half the cycle
set in_max [expr {0.5 * $clock_period}]
set out_max [expr {0.5 * $clock_period}]
set io_min 20

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports aclk]]
set_input_delay -max $in_max -clock aclk_ports $data_inputs
set_input_delay -min $io_min -clock aclk_ports $data_inputs
set_output_delay -max $out_max -clock aclk_ports [all_outputs]
set_output_delay -min $io_min -clock aclk_ports [all_outputs]

# The reset comes straight from the system's reset synchronizer flop on aclk,
# so it arrives a clock-to-output delay after the edge. The port readies are
# gated by it directly, so that no port accepts a transfer during reset.
set_input_delay -max 100 -clock aclk_ports [get_ports aresetn]

set_load 2 [all_outputs]
