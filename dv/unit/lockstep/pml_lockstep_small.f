../../../rtl/pkg/pml_pkg.sv
../../../rtl/common/pml_checks_on.sv
../../../rtl/lockstep/pml_cmp_tree.sv
../../../rtl/lockstep/pml_lockstep.sv
-GCHANNELS=2
-GSTATE_W=512
-GAXI_DATA_W=64
-GCOP_PORTS=1
-GSKEW_W=265
-GRFW_W=38
-GCSRW_W=39
-GAXI_W=200
-GTCM_W=17
-GIRQ_W=1
-GCOP_W=66
-GRA_W=16
-GWINDOW=4
