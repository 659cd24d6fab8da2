../../rtl/pkg/pml_pkg.sv
../../rtl/common/pml_checks_on.sv
../../rtl/roles/pml_roles.sv
../pml_roles_check.sv
-GCHANNELS=2
-GWINDOW=4
-GREQUEST_W=284
-GREPORT_W=57
-GSTATE_W=512
-GAXI_DATA_W=64
-GCOP_PORTS=1
-GREQUEST_VALIDS=284'h80000000000000020000000000000000004000000000000000800020000000000000000
