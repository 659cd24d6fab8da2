../../rtl/pkg/pml_pkg.sv
../../rtl/common/pml_checks_on.sv
../../rtl/common/pml_ram_ar.sv
../../rtl/common/pml_ecc_enc.sv
../../rtl/common/pml_ecc_dec.sv
../../rtl/tcm/pml_secded_dec.sv
../../rtl/commit/pml_secded_correct.sv
../../rtl/commit/pml_held_enc.sv
../../rtl/commit/pml_held_dec.sv
../../rtl/replay/pml_replay_log.sv
../pml_replay_log_check.sv
-GWINDOW=8
-GDEPTH=16
-GFIELDS_W=16
