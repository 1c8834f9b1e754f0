# Registered outputs of Axial-L2C, run by `make elab` on the netlist that syn/elab.ys leaves
# (flattened, processes mapped to flops and multiplexers, memories as $mem cells). Every output
# port of axl_l2c must be driven straight from a flop: no gate, multiplexer or memory read port
# between the flop and the port. Internal names are hidden first so that each driving cell
# connects to the port wire itself. The offending ports are listed in the log ("axl_l2c/<port>")
# before the assertion fails. Bits that are constants, or wired to another port, remain as
# connections in the netlist written after this script; the Makefile checks those.
rename -hide w:* i:* o:* %u %d
opt_clean
select -set outs o:*
select -set drivers @outs %ci1 c:* %i
select -set comb_drivers @drivers t:$*dff* %d
select -list @comb_drivers %co1 @outs %i
select -assert-none @comb_drivers %co1 @outs %i
