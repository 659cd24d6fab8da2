../../../rtl/pkg/pml_pkg.sv
../../../rtl/common/pml_checks_on.sv
../../../rtl/emu/pml_regs.sv
--top pml_regs
-GCHANNELS=3
