../../../rtl/pkg/pml_pkg.sv
../../../rtl/common/pml_checks_on.sv
../../../rtl/lockstep/pml_bundle.sv
-GSTATE_W=512
-GXLEN=32
-GISSUE=1
-GREAD_PORTS=2
-GAXI_DATA_W=64
-GCOP_PORTS=1
