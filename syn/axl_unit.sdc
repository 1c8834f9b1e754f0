# Timing constraints of one unit of axl_l2c synthesized on its own (unit by unit), ASAP7, units
# of picoseconds. The unit runs on the core clock clk_i at 500 MHz; a unit with an APB side
# (the register block) also has pclk_i at 100 MHz, asynchronous.

set clk_period 2000
set apb_period  10000

create_clock -name clk -period $clk_period [get_ports clk_i]
set has_pclk [expr {[llength [get_ports -quiet pclk_i]] > 0}]
if {$has_pclk} {
  create_clock -name pclk -period $apb_period [get_ports pclk_i]
}

# Functional mode, as in axl_l2c.sdc: a unit with the test mode input (the register block's
# crossings, whose reset synchronizers it bypasses) has test_en_i held low. Without it the
# bypass joins presetn_i to the core-side reset pins as a timed path that the functional mode
# never has.
set test_en [get_ports -quiet test_en_i]
if {[llength $test_en] > 0} {
  set_case_analysis 0 $test_en
}

# Boundary budget: the neighbouring unit gets 30% of the period on its side of each boundary
# path (its register's clock-to-output and the wire before an input; the wire, its logic and
# setup after an output), as at the ports of the whole block (axl_l2c.sdc). Units exchange
# credits and registered valids, so most boundary paths start or end at a register.
set core_io [expr {0.3 * $clk_period}]
set apb_io  [expr {0.3 * $apb_period}]

# Hold at the ports, as in axl_l2c.sdc: the delays above are maximum delays only; the minimum
# input and output delays are 0. A path from a register of one unit to a register of another is
# then hold-checked in full at the receiving unit's input (the launching unit's clock-to-output
# and wire taken as 0, the earliest they can be), and the launching unit's output check asks
# only that its output does not change before the clock edge. With the units laid out one by
# one, every path between two units is hold-checked once, with no figure of the neighbour
# assumed.
set io_min 0
# Inputs (not the clocks) driven by the library's x2 buffer, the size of a neighbouring unit's
# register or gate output (and the input driver the platform's synthesis settings assume);
# outputs loaded with 4 fF: four inputs of that buffer (0.51 fF each) and about 12 um of signal
# wire to the neighbour (0.17 fF/um, the platform's figure).
set io_drive_cell BUFx2_ASAP7_75t_R
set io_drive_pin  Y
set io_load       4.0

# Core-domain ports: every port except the clocks and the APB port
set core_in {}
foreach port [all_inputs] {
  set name [get_name $port]
  set apb_in {^(clk|pclk|psel|penable|pwrite|paddr|pwdata|pstrb|pprot|presetn)_i(\[[0-9]+\])?$}
  if {![regexp $apb_in $name]} {
    lappend core_in $port
  }
}
set core_out {}
foreach port [all_outputs] {
  if {![regexp {^(prdata|pready|pslverr)_o(\[[0-9]+\])?$} [get_name $port]]} {
    lappend core_out $port
  }
}
set_input_delay  -max $core_io -clock clk $core_in
set_input_delay  -min $io_min -clock clk $core_in
set_output_delay -max $core_io -clock clk $core_out
set_output_delay -min $io_min -clock clk $core_out
set_driving_cell -lib_cell $io_drive_cell -pin $io_drive_pin $core_in
set_load $io_load $core_out
if {$has_pclk} {
  set apb_inputs  [get_ports -quiet {presetn_i psel_i penable_i pwrite_i paddr_i* pwdata_i* \
                                     pstrb_i* pprot_i*}]
  set apb_outputs [get_ports -quiet {prdata_o* pready_o pslverr_o}]
  set_input_delay  -max $apb_io -clock pclk $apb_inputs
  set_input_delay  -min $io_min -clock pclk $apb_inputs
  set_output_delay -max $apb_io -clock pclk $apb_outputs
  set_output_delay -min $io_min -clock pclk $apb_outputs
  set_driving_cell -lib_cell $io_drive_cell -pin $io_drive_pin $apb_inputs
  set_load $io_load $apb_outputs

  # As in axl_l2c.sdc: asynchronous clocks, first synchronizer stages and the release of each
  # reset into the crossings' reset synchronizers of the other domain cut, handshake data
  # bounded by one destination period.
  set_clock_groups -asynchronous -allow_paths -group [get_clocks clk] -group [get_clocks pclk]
  set_false_path -to [get_pins -hierarchical {*sync_q?0?*/D}]
  set cdc_rst_pins [get_pins -hierarchical {*u_cdc_*u_rst_*sync_q*/RESETN}]
  if {[llength $cdc_rst_pins] == 0} {
    error "axl_unit.sdc: reset synchronizers of the crossings (u_rst_src, u_rst_dst) not found"
  }
  set_false_path -to $cdc_rst_pins
  set cdc_req_data [get_cells -hierarchical {*u_cdc_req*data*}]
  set cdc_rsp_data [get_cells -hierarchical {*u_cdc_rsp*data*}]
  if {[llength $cdc_req_data] == 0 || [llength $cdc_rsp_data] == 0} {
    error "axl_unit.sdc: handshake data registers (data_q, dst_data_o) not found"
  }
  set_max_delay $clk_period -from $cdc_req_data -to [get_clocks clk]
  set_max_delay $apb_period -from $cdc_rsp_data -to [get_clocks pclk]
}
