// Property modules bound into every instance of the common blocks
bind swl_free_list swl_free_list_props #(.Depth(Depth)) u_free_list_props (.*);
bind swl_fifo swl_fifo_props #(
    .Depth(Depth),
    .Width(Width)
) u_fifo_props (.*);
bind swl_skid swl_skid_props #(.Width(Width)) u_skid_props (.*);
bind swl_rr_arb swl_rr_arb_props #(.N(N)) u_rr_arb_props (.*);
bind swl_probe_sched_drr swl_probe_sched_drr_props #(
    .N(N),
    .Cost(Cost),
    .DebtReads(DebtReads),
    .CreditReads(CreditReads),
    .HopReads(HopReads)
) u_drr_props (.*);
bind swl_read_tracker swl_read_tracker_props #(
    .Cfg(Cfg)
) u_read_tracker_props (
    .s2_last(s2_q.last),
    .s2_hop(s2_q.hop),
    .s2_rid(s2_q.rid),
    .list_free(u_free_list.free_q),
    .list_queue(u_free_list.held_q),
    .list_queue_count(u_free_list.held_count_q),
    .*
);
bind swl_update swl_update_props #(.Cfg(Cfg)) u_update_props (.*);
