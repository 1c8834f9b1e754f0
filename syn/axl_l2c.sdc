# Timing constraints of axl_l2c (ASAP7, units of picoseconds in the platform libraries).
# Core clock 500 MHz, APB clock 100 MHz, asynchronous to each other.

set core_period 2000
set apb_period  10000
# Input and output delays: 30% of the clock period of the port's domain.
set core_io [expr {0.3 * $core_period}]
set apb_io  [expr {0.3 * $apb_period}]

create_clock -name clk  -period $core_period [get_ports clk_i]
create_clock -name pclk -period $apb_period  [get_ports pclk_i]

# The only crossing between the domains is the register block's request/acknowledge handshake
# through the common synchronizer cells; no other path between them is timed.
set_clock_groups -asynchronous -group [get_clocks clk] -group [get_clocks pclk]

# APB port (and its reset) in the pclk domain.
set apb_in  [get_ports {presetn_i psel_i penable_i pwrite_i paddr_i* pwdata_i* pstrb_i* pprot_i*}]
set apb_out [get_ports {prdata_o* pready_o pslverr_o}]
set_input_delay  $apb_io -clock pclk $apb_in
set_output_delay $apb_io -clock pclk $apb_out

# Every other port is in the core clock domain: AXI subordinate and manager ports, core reset,
# test mode and interrupts.
set core_in  [get_ports {rst_ni test_en_i s_axi_*_i m_axi_*_i}]
set core_out [get_ports {s_axi_*_o m_axi_*_o irq_err_o irq_maint_o}]
set_input_delay  $core_io -clock clk $core_in
set_output_delay $core_io -clock clk $core_out

# The first flop of each synchronizer (axl_sync, register sync_q[0]) samples a signal of the
# other clock domain or an asynchronous reset release. Its timing cannot be met by construction;
# metastability is resolved by the following stage, so only paths ending at those D pins are cut.
set sync_first_d [get_pins -hierarchical {*sync_q?0?*/D}]
if {[llength $sync_first_d] > 0} {
  set_false_path -to $sync_first_d
}
