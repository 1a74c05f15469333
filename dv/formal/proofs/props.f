swl_lpm_pkg.sv
swl_free_list.sv
swl_fifo.sv
swl_skid.sv
swl_rr_arb.sv
swl_probe_sched_drr.sv
swl_ram_1r1w.sv
swl_read_tracker_compare.sv
swl_read_tracker.sv
swl_update_arb.sv
swl_update_check.sv
swl_update_fence.sv
swl_update_write.sv
swl_update_retire.sv
swl_update_ctx.sv
swl_update.sv
swl_free_list_props.sv
swl_fifo_props.sv
swl_skid_props.sv
swl_rr_arb_props.sv
swl_probe_sched_drr_props.sv
swl_read_tracker_props.sv
swl_update_props.sv
swl_props_bind.sv
