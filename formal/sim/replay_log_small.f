../../rtl/pkg/pml_pkg.sv
../../rtl/common/pml_ram_ar.sv
../../rtl/replay/pml_replay_log.sv
../pml_replay_log_check.sv
-GWINDOW=4
-GDEPTH=8
-GWIDTH=16
