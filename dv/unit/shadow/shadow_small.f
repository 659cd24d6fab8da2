../../../rtl/pkg/pml_pkg.sv
../../../rtl/common/pml_checks_on.sv
../../../rtl/common/pml_ram_ar.sv
../../../rtl/chan/pml_shadow.sv
-GSTATE_W=512
-GWINDOW=4
