../../rtl/pkg/pml_pkg.sv
../../rtl/common/pml_checks_on.sv
../../rtl/roles/pml_roles.sv
../pml_roles_check.sv
-GCHANNELS=3
-GWINDOW=8
-GREQUEST_W=422
-GREPORT_W=57
-GSTATE_W=1024
-GAXI_DATA_W=128
-GCOP_PORTS=2
-GREQUEST_VALIDS=422'h2000000000000000800000000000000000000000000000000000100000000000000020000c00000000000000000000000000000000
