[tasks]
copy_small : small
copy_large : large
copy_small copy_large : copy

[options]
mode prove
timeout 180

[engines]
# Read the model again before the proof, because sby folds the assumptions
# into the property first and scorr needs them as constraints to pair the
# flops of the two copies.
abc read_aiger model/design_aiger.aig; strash; scorr -c -F 4; fold; pdr

[script]
copy: tcl mutant.tcl none
small: read_slang -D FORMAL -D SYNTHESIS --top pml_coord_twin -G CHANNELS=2 -G WINDOW=4 -G LINK_PORTS=1 pml_pkg.sv pml_fault_class.sv pml_coord.sv pml_coord_mutant.sv pml_coord_check.sv pml_coord_twin.sv
large: read_slang -D FORMAL -D SYNTHESIS --top pml_coord_twin -G CHANNELS=3 -G WINDOW=8 -G LINK_PORTS=2 pml_pkg.sv pml_fault_class.sv pml_coord.sv pml_coord_mutant.sv pml_coord_check.sv pml_coord_twin.sv
prep -top pml_coord_twin
chformal -assert -remove pml_coord_twin/u_original.u_check.*

# Start every flop at zero so that the copies start alike
# Reset is asserted in the first cycle and every coordinator flop has a
# synchronous reset, so the start value is never compared.
setundef -zero -init

[files]
../rtl/pkg/pml_pkg.sv
../rtl/coord/pml_fault_class.sv
../rtl/coord/pml_coord.sv
../dv/mutants/mutants.tsv
mutant.tcl
pml_coord_check.sv
pml_coord_twin.sv
