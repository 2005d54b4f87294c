set clk_period 12.5

# CLOCK
create_clock -name clk -period $clk_period [get_ports clk]

# PORT CLOCK
# Every AXI, ACE and APB peer is a flop on the same balanced tree as the
# bridge, so the ports are timed against a virtual clock whose source latency
# is the bridge's own smallest (early) and largest (late) insertion delay, and
# every check takes its pessimistic edge. An SDC read by the flow has no
# per-corner latency, and a -min or -max pair would select the analysis
# rather than the corner, which leaves slow-corner output hold optimistic.
# One pair therefore serves both corners and both analyses. The early figure
# is the fast corner's smallest and the late figure the slow corner's
# largest, which keeps every port check pessimistic at both corners.
# Figures from the clock insertion line of the clock tree stage log
# (4_1_cts) of an earlier make pnr at the reduced sizes, placement
# parasitics. make synth uses them as they are. The layout flow replaces them
# after clock tree synthesis with the figures of the tree it has just built.
set port_latency_early 0.903
set port_latency_late 2.086
create_clock -name clk_port -period $clk_period
set_clock_latency -source -early $port_latency_early [get_clocks clk_port]
set_clock_latency -source -late $port_latency_late [get_clocks clk_port]

# PORT DELAYS
# 30% of the period is left to the peer's clock-to-output and the wiring, and
# 70% to our logic. The minimum of zero covers a peer flop placed next to ours
# with no wire delay, which is the hold case.
set io_max [expr {0.3 * $clk_period}]
set io_min 0.0
set data_inputs [lsearch -all -inline -not -exact [all_inputs] [get_ports clk]]
set data_inputs [lsearch -all -inline -not -exact $data_inputs [get_ports rst_n]]
set_input_delay -max $io_max -clock clk_port $data_inputs
set_input_delay -min $io_min -clock clk_port $data_inputs
set_output_delay -max $io_max -clock clk_port [all_outputs]
set_output_delay -min $io_min -clock clk_port [all_outputs]

# RESET
# rst_n only reaches the reset synchronizer, which asserts asynchronously and
# releases on clk, so no timed path starts at the port.
set_false_path -from [get_ports rst_n]
