../../../rtl/pkg/pml_pkg.sv
../../../rtl/emu/pml_regs.sv
--top pml_regs
