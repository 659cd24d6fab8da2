../../../rtl/pkg/pml_pkg.sv
../../../rtl/common/pml_checks_on.sv
../../../rtl/common/pml_ram_ar.sv
../../../rtl/tcm/pml_secded_dec.sv
../../../rtl/tcm/pml_tcm.sv
