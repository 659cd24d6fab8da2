[tasks]
two
three

[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
two: read_slang -D FORMAL -D SYNTHESIS --top pml_roles -G CHANNELS=2 -G WINDOW=4 -G REQUEST_W=6 -G REPORT_W=5 -G STATE_W=3 -G AXI_DATA_W=64 -G COP_PORTS=1 -G REQUEST_VALIDS=37 pml_pkg.sv pml_roles.sv pml_roles_check.sv
three: read_slang -D FORMAL -D SYNTHESIS --top pml_roles -G CHANNELS=3 -G WINDOW=4 -G REQUEST_W=6 -G REPORT_W=5 -G STATE_W=3 -G AXI_DATA_W=64 -G COP_PORTS=1 -G REQUEST_VALIDS=37 pml_pkg.sv pml_roles.sv pml_roles_check.sv
prep -top pml_roles

[files]
../rtl/pkg/pml_pkg.sv
../rtl/roles/pml_roles.sv
pml_roles_check.sv
