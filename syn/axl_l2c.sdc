# Timing constraints of axl_l2c (ASAP7, units of picoseconds in the platform libraries).
# Core clock clk_i 500 MHz, APB clock pclk_i 100 MHz, asynchronous to each other. The flow reads
# the core period from the "set clk_period" line for its synthesis settings.

set clk_period 2000
set apb_period  10000

create_clock -name clk  -period $clk_period [get_ports clk_i]
create_clock -name pclk -period $apb_period  [get_ports pclk_i]

# Boundary budget: the block on the other side of a port (AXI interconnect, DRAM controller,
# APB bridge) is given 30% of the port's clock period for its part of each boundary path:
# clock-to-output and wire before an input, wire, logic and setup after an output. The cache
# keeps 70% (1.4 ns at 500 MHz) for its own logic between a port and its first or last
# register, which is its budget for an unregistered valid/ready decision at the boundary.
set core_io [expr {0.3 * $clk_period}]
set apb_io  [expr {0.3 * $apb_period}]

# Hold at the ports: the delays above are maximum delays (setup) only. The minimum input delay
# is 0: the block on the other side may launch from a flop with any clock-to-output and a short
# wire, and 0 is the earliest such a path can arrive, so the hold check of every path from an
# input to the cache's first register assumes nothing of the other side (a figure of the
# neighbour's clock-to-output would hold only for that neighbour). The minimum output delay is 0
# as well: the other side meets the hold of its own first register with a change that may arrive
# at its input at the clock edge, by the same rule as the cache's inputs. Between two blocks
# that follow this rule every path is hold-checked once, on the receiving side, in full.
set io_min 0
# The ports are driven and loaded as between two units of the block: every input (not the two
# clocks) by the library's x2 buffer (BUFx2, the input driver the platform's synthesis settings
# assume), every output by 4 fF (four inputs of that buffer, 0.51 fF each, and about 12 um of
# signal wire at the platform's 0.17 fF/um). An integrator with a different interconnect
# changes these.
set io_drive_cell BUFx2_ASAP7_75t_R
set io_drive_pin  Y
set io_load       4.0

# APB port (and its reset) in the pclk domain
set apb_in  [get_ports {presetn_i psel_i penable_i pwrite_i paddr_i* pwdata_i* pstrb_i* pprot_i*}]
set apb_out [get_ports {prdata_o* pready_o pslverr_o}]
set_input_delay  -max $apb_io -clock pclk $apb_in
set_input_delay  -min $io_min -clock pclk $apb_in
set_output_delay -max $apb_io -clock pclk $apb_out
set_output_delay -min $io_min -clock pclk $apb_out

# Every other port is in the core clock domain: AXI subordinate (with the ACE channels of the
# coherent ports) and manager ports, core reset, test mode, interrupts, the way power
# handshakes with the SoC power controller and the fuse inputs (both taken through synchronizers,
# so their input delay only bounds the path to the first stage, which is cut below).
set core_in  [get_ports {rst_ni test_en_i s_axi_*_i m_axi_*_i pwr_*_i fuse_*_i}]
set core_out [get_ports {s_axi_*_o m_axi_*_o irq_err_o irq_maint_o pwr_*_o}]
set_input_delay  -max $core_io -clock clk $core_in
set_input_delay  -min $io_min -clock clk $core_in
set_output_delay -max $core_io -clock clk $core_out
set_output_delay -min $io_min -clock clk $core_out
set_driving_cell -lib_cell $io_drive_cell -pin $io_drive_pin [concat $apb_in $core_in]
set_load $io_load [concat $apb_out $core_out]

# Every port but the two clocks has a delay: a port that none of the patterns above matches
# (a port added to the top level) stops the run instead of going untimed.
set delayed_in  [expr {[llength $apb_in] + [llength $core_in]}]
set delayed_out [expr {[llength $apb_out] + [llength $core_out]}]
if {$delayed_in != [llength [all_inputs]] - 2 || $delayed_out != [llength [all_outputs]]} {
  error "axl_l2c.sdc: $delayed_in of [llength [all_inputs]] inputs (two clocks) and\
    $delayed_out of [llength [all_outputs]] outputs have a delay"
}

# Functional mode: test_en_i (clock gates open, reset synchronizers bypassed) is held low.
set_case_analysis 0 [get_ports test_en_i]

# The two clocks are asynchronous. -allow_paths keeps the paths between them visible to the
# exceptions below (without it the clock groups would override the maximum-delay constraints
# of the handshake data); the first synchronizer stages are cut and the handshake data paths
# are bounded, so any other path between the domains is timed as if synchronous and shows up
# in the timing report as a crossing outside the common cells.
set_clock_groups -asynchronous -allow_paths -group [get_clocks clk] -group [get_clocks pclk]

# The first flop of each synchronizer (axl_sync, register sync_q[0]) samples a signal of the
# other clock domain or an asynchronous reset release. Its timing cannot be met by construction;
# metastability is resolved by the following stage, so only paths ending at those D pins are cut.
set sync_first_d [get_pins -hierarchical {*sync_q?0?*/D}]
if {[llength $sync_first_d] == 0} {
  error "axl_l2c.sdc: no synchronizer first-stage flops (sync_q\[0\]) found"
}
set_false_path -to $sync_first_d

# Each reset of the register block's crossings (axl_cdc_hs) is also brought into the other
# domain through a reset synchronizer of the crossing (instances u_rst_src and u_rst_dst):
# its assertion is asynchronous by design and its release is resolved by the synchronizer's
# second stage, whose input is still low then. The paths from the other domain's reset to the
# asynchronous reset pins of those flops (recovery and removal, timed after placement) are cut.
set cdc_rst_pins [get_pins -hierarchical {*u_cdc_*u_rst_*sync_q*/RESETN}]
if {[llength $cdc_rst_pins] == 0} {
  error "axl_l2c.sdc: reset synchronizers of the register block's crossings not found"
}
set_false_path -to $cdc_rst_pins

# Handshake data of the register block's crossings (axl_cdc_hs, register data_q): the word is
# held from its capture, launched by the same source edge as req, until ack returns. The
# destination uses it no earlier than two destination edges after req reaches the first
# synchronizer stage, so the path from data_q into the destination domain must settle within
# one destination period. The bound holds the crossing's skew without a synchronizer on each
# bit; the paths are not otherwise timed (the clocks are asynchronous). The synthesis flow names
# a register after the net it drives, so data_q appears as dst_data_o: the patterns match the
# data registers of the two instances under either name.
set cdc_req_data [get_cells -hierarchical {*u_cdc_req*data*}]
set cdc_rsp_data [get_cells -hierarchical {*u_cdc_rsp*data*}]
if {[llength $cdc_req_data] == 0 || [llength $cdc_rsp_data] == 0} {
  error "axl_l2c.sdc: handshake data registers of the register block (data_q, dst_data_o) not found"
}
set_max_delay $clk_period -from $cdc_req_data -to [get_clocks clk]
set_max_delay $apb_period  -from $cdc_rsp_data -to [get_clocks pclk]
