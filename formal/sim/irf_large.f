../../rtl/pkg/pml_pkg.sv
../../rtl/common/pml_checks_on.sv
../../rtl/common/pml_ram_ar.sv
../../rtl/common/pml_ecc_enc.sv
../../rtl/common/pml_word_enc.sv
../../rtl/common/pml_word_syn.sv
../../rtl/common/pml_word_fix.sv
../../rtl/common/pml_word_dec.sv
../../rtl/chan/pml_irf.sv
../pml_irf_check.sv
-GXLEN=64
-GISSUE=2
-GREAD_PORTS=4
-GWINDOW=8
