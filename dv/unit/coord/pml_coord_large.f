../../../rtl/pkg/pml_pkg.sv
../../../rtl/coord/pml_coord.sv
-GWINDOW=8
-GLINK_PORTS=2
