[tasks]
m129_three : three
m131_two : two
m131_three : three
m140_two : two
m129_three : m129
m131_two m131_three : m131
m140_two : m140

[options]
mode prove
timeout 180

[engines]
abc pdr

[script]
m129: tcl mutant.tcl M129
m131: tcl mutant.tcl M131
m140: tcl mutant.tcl M140
two: read_slang -D SYNTHESIS --top pml_lockstep --top pml_lockstep_mutant -G CHANNELS=2 -G STATE_W=4 -G AXI_DATA_W=64 -G COP_PORTS=1 -G RFW_W=2 -G CSRW_W=2 -G AXI_W=2 -G TCM_W=2 -G IRQ_W=1 -G COP_W=2 -G RA_W=2 -G WINDOW=4 pml_pkg.sv pml_cmp_tree.sv pml_lockstep.sv pml_lockstep_mutant.sv
three: read_slang -D SYNTHESIS --top pml_lockstep --top pml_lockstep_mutant -G CHANNELS=3 -G STATE_W=4 -G AXI_DATA_W=64 -G COP_PORTS=1 -G RFW_W=2 -G CSRW_W=2 -G AXI_W=2 -G TCM_W=2 -G IRQ_W=1 -G COP_W=2 -G RA_W=2 -G WINDOW=8 pml_pkg.sv pml_cmp_tree.sv pml_lockstep.sv pml_lockstep_mutant.sv
proc

# Compare every output of the two copies in every cycle, under free inputs
miter -equiv -flatten -make_assert pml_lockstep pml_lockstep_mutant pml_lockstep_miter
prep -top pml_lockstep_miter

# Start every flop at zero so that the copies start alike
# The flops without a reset only delay the operands, so after two cycles of
# free inputs they can hold any value, and reset is a free input. The states
# reached from zero therefore hold every state after a reset.
setundef -zero -init

[files]
../rtl/pkg/pml_pkg.sv
../rtl/lockstep/pml_cmp_tree.sv
../rtl/lockstep/pml_lockstep.sv
../dv/mutants/mutants.tsv
mutant.tcl
