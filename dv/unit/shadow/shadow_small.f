../../../rtl/pkg/pml_pkg.sv
../../../rtl/common/pml_checks_on.sv
../../../rtl/common/pml_ram_ar.sv
../../../rtl/common/pml_ecc_enc.sv
../../../rtl/common/pml_word_enc.sv
../../../rtl/common/pml_word_syn.sv
../../../rtl/common/pml_word_fix.sv
../../../rtl/chan/pml_shadow.sv
-GSTATE_W=512
-GWINDOW=4
