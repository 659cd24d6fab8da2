[tasks]
m117_small m122_small m124_small m127_small m128_small : small
m117_large m122_large m124_large m127_large m128_large : large
m117_small m117_large : m117
m122_small m122_large : m122
m124_small m124_large : m124
m127_small m127_large : m127
m128_small m128_large : m128
m117_large m122_large : slow

[options]
mode prove
timeout 180

# Allow the Large proofs of M117 and M122 longer
# Their faults change flops that stay unequal for many cycles without
# reaching an output, which scorr cannot pair, so pdr has to find the
# invariant. Each took 4 to 7 minutes with two proofs running at once.
slow: timeout 900

[engines]
# Read the model again before the proof, because sby folds the assumptions
# into the property first and scorr needs them as constraints to pair the
# flops of the two copies.
abc read_aiger model/design_aiger.aig; strash; scorr -c -F 4; fold; pdr

[script]
m117: tcl mutant.tcl M117
m122: tcl mutant.tcl M122
m124: tcl mutant.tcl M124
m127: tcl mutant.tcl M127
m128: tcl mutant.tcl M128
small: read_slang -D FORMAL -D SYNTHESIS --top pml_coord_twin -G CHANNELS=2 -G WINDOW=4 -G LINK_PORTS=1 pml_pkg.sv pml_fault_class.sv pml_coord.sv pml_fault_class_mutant.sv pml_coord_mutant.sv pml_coord_check.sv pml_coord_twin.sv
large: read_slang -D FORMAL -D SYNTHESIS --top pml_coord_twin -G CHANNELS=3 -G WINDOW=8 -G LINK_PORTS=2 pml_pkg.sv pml_fault_class.sv pml_coord.sv pml_fault_class_mutant.sv pml_coord_mutant.sv pml_coord_check.sv pml_coord_twin.sv
prep -top pml_coord_twin
chformal -assert -remove pml_coord_twin/u_original.u_check.*

# Start every flop at zero so that the copies start alike
# Reset is asserted in the first cycle, and every coordinator flop is reset or
# loaded from the inputs in it, so the start value is never compared.
setundef -zero -init

[files]
../rtl/pkg/pml_pkg.sv
../rtl/coord/pml_fault_class.sv
../rtl/coord/pml_coord.sv
../dv/mutants/mutants.tsv
mutant.tcl
pml_coord_check.sv
pml_coord_twin.sv
