../../../rtl/pkg/pml_pkg.sv
../../../rtl/common/pml_checks_on.sv
../../../rtl/common/pml_ram_ar.sv
../../../rtl/chan/pml_irf.sv
-GXLEN=64
-GISSUE=2
-GREAD_PORTS=4
-GWINDOW=8
