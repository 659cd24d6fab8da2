../../../rtl/pkg/pml_pkg.sv
../../../rtl/common/pml_checks_on.sv
../../../rtl/lockstep/pml_cmp_tree.sv
../../../rtl/lockstep/pml_lockstep.sv
-GCHANNELS=3
-GSTATE_W=1024
-GAXI_DATA_W=128
-GCOP_PORTS=2
-GSKEW_W=411
-GRFW_W=140
-GCSRW_W=71
-GAXI_W=272
-GTCM_W=17
-GIRQ_W=1
-GCOP_W=132
-GRA_W=26
-GWINDOW=8
