../../../rtl/pkg/pml_pkg.sv
../../../rtl/common/pml_checks_on.sv
../../../rtl/lockstep/pml_bundle.sv
-GSTATE_W=1024
-GXLEN=64
-GISSUE=2
-GREAD_PORTS=4
-GAXI_DATA_W=128
-GCOP_PORTS=2
