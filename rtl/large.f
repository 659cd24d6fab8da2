pkg/pml_pkg.sv
common/pml_checks_on.sv
common/pml_ram_ar.sv
common/pml_ram_sel.sv
common/pml_sync.sv
common/pml_reset_sync.sv
common/pml_async_fifo.sv
common/pml_ecc_enc.sv
common/pml_ecc_dec.sv
common/pml_word_enc.sv
common/pml_word_syn.sv
common/pml_word_fix.sv
common/pml_word_dec.sv
chan/pml_irf.sv
chan/pml_csr.sv
chan/pml_shadow.sv
chan/pml_chan.sv
lockstep/pml_bundle.sv
lockstep/pml_cmp_tree.sv
lockstep/pml_lockstep.sv
lockstep/pml_chk_present.sv
coord/pml_fault_class.sv
coord/pml_coord.sv
commit/pml_secded_correct.sv
commit/pml_held_enc.sv
commit/pml_held_dec.sv
commit/pml_commit_queue.sv
commit/pml_commit.sv
replay/pml_replay_log.sv
replay/pml_replay.sv
tcm/pml_secded_dec.sv
tcm/pml_tcm.sv
xdom/pml_xdom_monitor.sv
xdom/pml_xdom_link.sv
xdom/pml_xdom_check.sv
xdom/pml_xdom_cut.sv
xdom/pml_xdom_owed.sv
xdom/pml_xdom_end.sv
xdom/pml_xdom_hub.sv
xdom/pml_xdom_port.sv
xdom/pml_xdom.sv
emu/pml_emu.sv
emu/pml_regs.sv
roles/pml_roles.sv
top/pml_top.sv
top/pml_top_large.sv
