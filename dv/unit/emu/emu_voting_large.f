../../../rtl/pkg/pml_pkg.sv
../../../rtl/common/pml_checks_on.sv
../../../rtl/common/pml_ram_ar.sv
../../../rtl/emu/pml_emu.sv
--top pml_emu
-GCHANNELS=3
