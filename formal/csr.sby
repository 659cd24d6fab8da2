[tasks]
control_one control one
control_two control two
restore_one restore one
restore_two restore two

[options]
control: mode prove
restore: mode bmc
restore_one: depth 16
restore_two: depth 14
timeout 180

[engines]
control: abc pdr
restore: smtbmc bitwuzla

[script]
one: read_slang -D FORMAL -D SYNTHESIS --top pml_csr -G XLEN=4 -G WINDOW=4 -G SLOTS=1 pml_pkg.sv pml_ram_ar.sv pml_csr.sv pml_csr_check.sv
two: read_slang -D FORMAL -D SYNTHESIS --top pml_csr -G XLEN=4 -G WINDOW=4 -G SLOTS=2 pml_pkg.sv pml_ram_ar.sv pml_csr.sv pml_csr_check.sv
prep -top pml_csr
control: chformal -assert -remove pml_csr/u_check.a_read_restored

[files]
../rtl/pkg/pml_pkg.sv
../rtl/common/pml_ram_ar.sv
../rtl/chan/pml_csr.sv
pml_csr_check.sv
