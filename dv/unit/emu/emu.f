../../../rtl/pkg/pml_pkg.sv
../../../rtl/common/pml_ram_ar.sv
../../../rtl/emu/pml_emu.sv
