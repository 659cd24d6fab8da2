../../../rtl/pkg/pml_pkg.sv
../../../rtl/common/pml_ecc_enc.sv
../../../rtl/common/pml_ecc_dec.sv
../../../rtl/tcm/pml_secded_dec.sv
../../../rtl/commit/pml_secded_correct.sv
../../../rtl/commit/pml_held_dec.sv
../../../rtl/lockstep/pml_chk_present.sv
--top pml_chk_present
-GAXI_DATA_W=128
-GCOP_PORTS=2
