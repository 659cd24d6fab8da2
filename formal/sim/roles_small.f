../../rtl/pkg/pml_pkg.sv
../../rtl/common/pml_checks_on.sv
../../rtl/roles/pml_roles.sv
../pml_roles_check.sv
-GREQUEST_W=284
-GREPORT_W=59
-GPRESENT_W=224
