../../rtl/pkg/pml_pkg.sv
../../rtl/common/pml_checks_on.sv
../../rtl/coord/pml_fault_class.sv
../../rtl/coord/pml_coord.sv
../pml_coord_check.sv
-GCHANNELS=2
-GWINDOW=4
-GLINK_PORTS=1
