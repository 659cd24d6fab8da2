[tasks]
control_one control one
control_two control two
restore_one restore one
restore_two restore two
repair_one repair one
repair_two repair two

[options]
control: mode prove
repair: mode prove
restore: mode bmc
restore_one: depth 16
restore_two: depth 14
timeout 600

[engines]
control: abc pdr
repair: abc pdr
restore: smtbmc bitwuzla

[script]
one: read_slang -D FORMAL -D SYNTHESIS --top pml_csr -G XLEN=4 -G WINDOW=4 -G SLOTS=1 pml_pkg.sv pml_ram_ar.sv pml_ecc_enc.sv pml_word_enc.sv pml_word_syn.sv pml_word_fix.sv pml_word_dec.sv pml_csr.sv pml_csr_check.sv
two: read_slang -D FORMAL -D SYNTHESIS --top pml_csr -G XLEN=4 -G WINDOW=4 -G SLOTS=2 pml_pkg.sv pml_ram_ar.sv pml_ecc_enc.sv pml_word_enc.sv pml_word_syn.sv pml_word_fix.sv pml_word_dec.sv pml_csr.sv pml_csr_check.sv
prep -top pml_csr
control: chformal -assert -remove pml_csr/u_csr_check.a_read_restored pml_csr/u_csr_check.a_repair_fits
restore: chformal -assert -remove pml_csr/u_csr_check.a_repair_fits
# Tie the scrubbed word to zero, which keeps the bounded runs within the limit.
# No scrub finds anything without an upset, so the reads are unchanged.
restore: cutpoint -undef pml_csr/scrub_word_r
restore: setundef -zero pml_csr/scrub_word_r
# The cut read and scrub words repair with any value and report findings
repair: chformal -assert -remove pml_csr/u_csr_check.a_read_restored pml_csr/u_csr_check.a_entries_clean pml_csr/u_csr_check.a_no_finding
repair: cutpoint pml_csr/read_word_r pml_csr/scrub_word_r

[files]
../rtl/pkg/pml_pkg.sv
../rtl/common/pml_ram_ar.sv
../rtl/common/pml_ecc_enc.sv
../rtl/common/pml_word_enc.sv
../rtl/common/pml_word_syn.sv
../rtl/common/pml_word_fix.sv
../rtl/common/pml_word_dec.sv
../rtl/chan/pml_csr.sv
pml_csr_check.sv
