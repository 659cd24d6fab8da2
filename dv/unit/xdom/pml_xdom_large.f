../../../rtl/pkg/pml_pkg.sv
../../../rtl/common/pml_checks_on.sv
../../../rtl/common/pml_ram_ar.sv
../../../rtl/common/pml_ram_sel.sv
../../../rtl/common/pml_sync.sv
../../../rtl/common/pml_reset_sync.sv
../../../rtl/common/pml_async_fifo.sv
../../../rtl/common/pml_ecc_enc.sv
../../../rtl/common/pml_ecc_dec.sv
../../../rtl/xdom/pml_xdom_monitor.sv
../../../rtl/xdom/pml_xdom_link.sv
../../../rtl/xdom/pml_xdom_check.sv
../../../rtl/xdom/pml_xdom_cut.sv
../../../rtl/xdom/pml_xdom_owed.sv
../../../rtl/xdom/pml_xdom_end.sv
../../../rtl/xdom/pml_xdom_hub.sv
../../../rtl/xdom/pml_xdom_port.sv
../../../rtl/xdom/pml_xdom.sv
-GWINDOW=8
-GREACH=4
