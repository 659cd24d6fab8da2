[tasks]
control
timeout

[options]
mode prove
timeout 180
timeout: depth 3

[engines]
control: abc pdr
timeout: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS --top pml_coord -G CHANNELS=3 -G WINDOW=4 -G LINK_PORTS=1 pml_pkg.sv pml_fault_class.sv pml_coord.sv pml_coord_check.sv
prep -top pml_coord
control: chformal -assert -remove pml_coord/u_check.a_request_by_timeout pml_coord/u_check.a_timer_match
timeout: chformal -assert -remove pml_coord/u_check.a_retry_step pml_coord/u_check.a_retry_held pml_coord/u_check.a_store_kept pml_coord/u_check.a_store_dropped pml_coord/u_check.a_restore_kept pml_coord/u_check.a_restore_escalates pml_coord/u_check.a_restore_dropped pml_coord/u_check.a_restore_double_cause pml_coord/u_check.a_restore_double_defers pml_coord/u_check.a_restore_double_fences pml_coord/u_check.a_double_dropped_in_k pml_coord/u_check.a_double_other_in_k pml_coord/u_check.a_double_other_escalates pml_coord/u_check.a_record_quiet pml_coord/u_check.a_record_held pml_coord/u_check.a_permanent_retry pml_coord/u_check.a_store_reset pml_coord/u_check.a_deferral_voting pml_coord/u_check.a_fence_deferral pml_coord/u_check.a_deferral_decided pml_coord/u_check.a_deferral_no_broadcast pml_coord/u_check.a_fence_once pml_coord/u_check.a_fence_run pml_coord/u_check.a_degrade_pulse pml_coord/u_check.a_degrade_record pml_coord/u_check.a_degrade_held

[files]
../rtl/pkg/pml_pkg.sv
../rtl/coord/pml_fault_class.sv
../rtl/coord/pml_coord.sv
pml_coord_check.sv
