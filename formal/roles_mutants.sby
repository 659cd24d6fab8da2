[tasks]
m103_two : two
m103_three : three
m103_two m103_three : m103

[options]
mode prove
timeout 180

[engines]
abc pdr

[script]
m103: tcl mutant.tcl M103
two: read_slang -D SYNTHESIS --top pml_roles --top pml_roles_mutant -G CHANNELS=2 -G WINDOW=4 -G REQUEST_W=6 -G REPORT_W=5 -G STATE_W=3 -G AXI_DATA_W=64 -G COP_PORTS=1 -G REQUEST_VALIDS=37 pml_pkg.sv pml_roles.sv pml_roles_mutant.sv
three: read_slang -D SYNTHESIS --top pml_roles --top pml_roles_mutant -G CHANNELS=3 -G WINDOW=4 -G REQUEST_W=6 -G REPORT_W=5 -G STATE_W=3 -G AXI_DATA_W=64 -G COP_PORTS=1 -G REQUEST_VALIDS=37 pml_pkg.sv pml_roles.sv pml_roles_mutant.sv
proc

# Compare every output of the two copies in every cycle, under free inputs
miter -equiv -flatten -make_assert pml_roles pml_roles_mutant pml_roles_miter
prep -top pml_roles_miter

# Start every flop at zero so that the copies start alike
# Every flop is loaded from the inputs in a reset cycle, and reset is a free
# input, so the states reached from zero hold every state after a reset.
setundef -zero -init

[files]
../rtl/pkg/pml_pkg.sv
../rtl/roles/pml_roles.sv
../dv/mutants/mutants.tsv
mutant.tcl
