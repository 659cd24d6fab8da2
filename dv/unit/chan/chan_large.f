../../../rtl/pkg/pml_pkg.sv
../../../rtl/common/pml_checks_on.sv
../../../rtl/common/pml_ram_ar.sv
../../../rtl/common/pml_ecc_enc.sv
../../../rtl/common/pml_word_enc.sv
../../../rtl/common/pml_word_syn.sv
../../../rtl/common/pml_word_fix.sv
../../../rtl/common/pml_word_dec.sv
../../../rtl/chan/pml_irf.sv
../../../rtl/chan/pml_csr.sv
../../../rtl/chan/pml_shadow.sv
../../../rtl/chan/pml_chan.sv
-GXLEN=64
-GISSUE=2
-GREAD_PORTS=4
-GWINDOW=8
-GCSR_SLOTS=2
-GSTATE_W=1024
-GCHANNEL=2
