[tasks]
single
dual

[options]
mode bmc
single: depth 16
dual: depth 12
timeout 180

[engines]
smtbmc bitwuzla

[script]
single: read_slang -D FORMAL -D SYNTHESIS --top pml_irf -G XLEN=2 -G ISSUE=1 -G READ_PORTS=1 -G WINDOW=4 pml_pkg.sv pml_ram_ar.sv pml_irf.sv pml_irf_check.sv
dual: read_slang -D FORMAL -D SYNTHESIS --top pml_irf -G XLEN=2 -G ISSUE=2 -G READ_PORTS=2 -G WINDOW=2 pml_pkg.sv pml_ram_ar.sv pml_irf.sv pml_irf_check.sv
prep -top pml_irf

[files]
../rtl/pkg/pml_pkg.sv
../rtl/common/pml_ram_ar.sv
../rtl/chan/pml_irf.sv
pml_irf_check.sv
