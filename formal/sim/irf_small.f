../../rtl/pkg/pml_pkg.sv
../../rtl/common/pml_checks_on.sv
../../rtl/common/pml_ram_ar.sv
../../rtl/chan/pml_irf.sv
../pml_irf_check.sv
-GXLEN=32
-GISSUE=1
-GREAD_PORTS=2
-GWINDOW=4
