+incdir+${SWL_ROOT}/rtl/common
${SWL_ROOT}/rtl/common/swl_lpm_pkg.sv
${SWL_ROOT}/rtl/common/swl_reset_sync.sv
${SWL_ROOT}/rtl/common/swl_rr_arb.sv
${SWL_ROOT}/rtl/common/swl_fifo.sv
${SWL_ROOT}/rtl/common/swl_ingress_queues.sv
${SWL_ROOT}/rtl/common/swl_skid.sv
${SWL_ROOT}/rtl/common/swl_free_list.sv
${SWL_ROOT}/rtl/common/swl_ram_1rw.sv
${SWL_ROOT}/rtl/common/swl_ram_1r1w.sv
${SWL_ROOT}/rtl/units/swl_admission.sv
${SWL_ROOT}/rtl/units/swl_hash.sv
${SWL_ROOT}/rtl/units/swl_bloom.sv
${SWL_ROOT}/rtl/units/swl_prio_select_rounds.sv
${SWL_ROOT}/rtl/units/swl_prio_select_decisions.sv
${SWL_ROOT}/rtl/units/swl_prio_select.sv
${SWL_ROOT}/rtl/units/swl_probe_sched_list.sv
${SWL_ROOT}/rtl/units/swl_probe_sched_drr.sv
${SWL_ROOT}/rtl/units/swl_probe_sched_pace.sv
${SWL_ROOT}/rtl/units/swl_probe_sched.sv
${SWL_ROOT}/rtl/units/swl_read_tracker_compare.sv
${SWL_ROOT}/rtl/units/swl_read_tracker.sv
${SWL_ROOT}/rtl/units/swl_completion.sv
${SWL_ROOT}/rtl/units/swl_regs_overlap.sv
${SWL_ROOT}/rtl/units/swl_regs_check.sv
${SWL_ROOT}/rtl/units/swl_regs_bank.sv
${SWL_ROOT}/rtl/units/swl_regs_stats.sv
${SWL_ROOT}/rtl/units/swl_regs_epoch.sv
${SWL_ROOT}/rtl/units/swl_regs_isolation.sv
${SWL_ROOT}/rtl/units/swl_regs_access.sv
${SWL_ROOT}/rtl/units/swl_regs_tenant.sv
${SWL_ROOT}/rtl/units/swl_regs_sequence.sv
${SWL_ROOT}/rtl/units/swl_regs_read.sv
${SWL_ROOT}/rtl/units/swl_regs.sv
${SWL_ROOT}/rtl/units/swl_update_arb.sv
${SWL_ROOT}/rtl/units/swl_update_check.sv
${SWL_ROOT}/rtl/units/swl_update_fence.sv
${SWL_ROOT}/rtl/units/swl_update_write.sv
${SWL_ROOT}/rtl/units/swl_update_retire.sv
${SWL_ROOT}/rtl/units/swl_update_turn.sv
${SWL_ROOT}/rtl/units/swl_update_ctx.sv
${SWL_ROOT}/rtl/units/swl_update.sv
${SWL_ROOT}/rtl/top/swl_lpm.sv
