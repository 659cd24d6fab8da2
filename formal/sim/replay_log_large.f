../../rtl/pkg/pml_pkg.sv
../../rtl/common/pml_ram_ar.sv
../../rtl/replay/pml_replay_log.sv
../pml_replay_log_check.sv
-GWINDOW=8
-GDEPTH=16
-GWIDTH=16
