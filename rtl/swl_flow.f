+incdir+${SWL_ROOT}/rtl/common
${SWL_ROOT}/rtl/flow/swl_flow_pkg.sv
${SWL_ROOT}/rtl/common/swl_reset_sync.sv
${SWL_ROOT}/rtl/common/swl_rr_arb.sv
${SWL_ROOT}/rtl/common/swl_fifo.sv
${SWL_ROOT}/rtl/common/swl_ingress_queues.sv
${SWL_ROOT}/rtl/common/swl_skid.sv
${SWL_ROOT}/rtl/common/swl_free_list.sv
${SWL_ROOT}/rtl/common/swl_ram_1rw.sv
${SWL_ROOT}/rtl/common/swl_ram_1r1w.sv
${SWL_ROOT}/rtl/flow/swl_flow_admission.sv
${SWL_ROOT}/rtl/flow/swl_flow_hash.sv
${SWL_ROOT}/rtl/flow/swl_flow_table.sv
${SWL_ROOT}/rtl/flow/swl_flow_cmd_pkg.sv
${SWL_ROOT}/rtl/flow/swl_flow_cmd_search.sv
${SWL_ROOT}/rtl/flow/swl_flow_cmd.sv
${SWL_ROOT}/rtl/flow/swl_flow_age_marks.sv
${SWL_ROOT}/rtl/flow/swl_flow_age_sweep.sv
${SWL_ROOT}/rtl/flow/swl_flow_age.sv
${SWL_ROOT}/rtl/flow/swl_flow_completion.sv
${SWL_ROOT}/rtl/flow/swl_flow_regs_stats.sv
${SWL_ROOT}/rtl/flow/swl_flow_regs.sv
${SWL_ROOT}/rtl/flow/swl_flow.sv
