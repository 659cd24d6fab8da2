[options]
mode prove
timeout 180

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS --top pml_commit_queue -G WINDOW=3 -G DEPTH=4 -G WIDTH=2 pml_pkg.sv pml_ram_ar.sv pml_commit_queue.sv pml_commit_queue_check.sv
prep -top pml_commit_queue

[files]
../rtl/pkg/pml_pkg.sv
../rtl/common/pml_ram_ar.sv
../rtl/commit/pml_commit_queue.sv
pml_commit_queue_check.sv
