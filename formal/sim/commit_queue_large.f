../../rtl/pkg/pml_pkg.sv
../../rtl/common/pml_ram_ar.sv
../../rtl/commit/pml_commit_queue.sv
../pml_commit_queue_check.sv
-GWINDOW=8
-GDEPTH=16
-GWIDTH=16
