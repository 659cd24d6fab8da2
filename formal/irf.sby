[tasks]
single
dual

[options]
mode bmc
single: depth 16
dual: depth 12
timeout 600

[engines]
smtbmc bitwuzla

[script]
single: read_slang -D FORMAL -D SYNTHESIS -D PROVE_READ_CODES --top pml_irf -G XLEN=2 -G ISSUE=1 -G READ_PORTS=1 -G WINDOW=4 pml_pkg.sv pml_ram_ar.sv pml_ecc_enc.sv pml_word_enc.sv pml_word_syn.sv pml_word_fix.sv pml_word_dec.sv pml_irf.sv pml_irf_check.sv
dual: read_slang -D FORMAL -D SYNTHESIS --top pml_irf -G XLEN=2 -G ISSUE=2 -G READ_PORTS=2 -G WINDOW=2 pml_pkg.sv pml_ram_ar.sv pml_ecc_enc.sv pml_word_enc.sv pml_word_syn.sv pml_word_fix.sv pml_word_dec.sv pml_irf.sv pml_irf_check.sv
prep -top pml_irf
flatten
cutpoint pml_irf/w:read_found_single pml_irf/w:scrub_found_single

[files]
../rtl/pkg/pml_pkg.sv
../rtl/common/pml_ram_ar.sv
../rtl/common/pml_ecc_enc.sv
../rtl/common/pml_word_enc.sv
../rtl/common/pml_word_syn.sv
../rtl/common/pml_word_fix.sv
../rtl/common/pml_word_dec.sv
../rtl/chan/pml_irf.sv
pml_irf_check.sv
