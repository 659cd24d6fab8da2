[options]
mode prove
timeout 180

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS --top pml_replay_log -G WINDOW=3 -G DEPTH=4 -G FIELDS_W=2 pml_pkg.sv pml_ram_ar.sv pml_ecc_enc.sv pml_ecc_dec.sv pml_secded_dec.sv pml_secded_correct.sv pml_held_enc.sv pml_held_dec.sv pml_replay_log.sv pml_replay_log_check.sv
prep -top pml_replay_log

[files]
../rtl/pkg/pml_pkg.sv
../rtl/common/pml_ram_ar.sv
../rtl/common/pml_ecc_enc.sv
../rtl/common/pml_ecc_dec.sv
../rtl/tcm/pml_secded_dec.sv
../rtl/commit/pml_secded_correct.sv
../rtl/commit/pml_held_enc.sv
../rtl/commit/pml_held_dec.sv
../rtl/replay/pml_replay_log.sv
pml_replay_log_check.sv
