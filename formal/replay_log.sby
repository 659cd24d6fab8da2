[options]
mode prove
timeout 180

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS --top pml_replay_log -G WINDOW=3 -G DEPTH=4 -G WIDTH=2 pml_pkg.sv pml_ram_ar.sv pml_replay_log.sv pml_replay_log_check.sv
prep -top pml_replay_log

[files]
../rtl/pkg/pml_pkg.sv
../rtl/common/pml_ram_ar.sv
../rtl/replay/pml_replay_log.sv
pml_replay_log_check.sv
