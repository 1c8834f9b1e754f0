# Elaboration checks of Axial-L2C, run by `make elab` after read_slang of the whole design and
# "hierarchy -check -top axl_l2c". read_slang flattens the design; memories stay $mem cells
# (no memory mapping).
proc
opt_clean
# Combinational loops, multiply driven nets, nets used without a driver.
check -assert
# Latches: the one intended latch is inside the clock gate cell (axl_clk_gate).
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr %u %u a:src=*axl_clk_gate.sv* %d
# read_slang connects undriven variable bits to the constant x; the Makefile looks for such
# module-level connections in the netlist written after this script.
