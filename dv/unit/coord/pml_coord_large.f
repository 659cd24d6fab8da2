../../../rtl/pkg/pml_pkg.sv
../../../rtl/common/pml_checks_on.sv
../../../rtl/coord/pml_fault_class.sv
../../../rtl/coord/pml_coord.sv
-GCHANNELS=3
-GWINDOW=8
-GLINK_PORTS=2
