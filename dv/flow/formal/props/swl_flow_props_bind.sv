// Property modules bound into the flow table units in simulation. The proofs
// instantiate them beside the unit instead, with a free choice of the tracked
// result, since a bound instance has nothing free to pick it with.
bind swl_flow_completion swl_flow_completion_props #(
    .Cfg(Cfg)
) u_completion_props (
    .track_pick_i(result_i.tag[3:0] == 4'd0),
    .*
);
bind swl_flow_admission swl_flow_admission_props #(
    .Cfg(Cfg)
) u_admission_props (
    .track_pick_i(s_lookup_tdata_i.tag[3:0] == 4'd0),
    .*
);
bind swl_flow_age_marks swl_flow_age_marks_props #(
    .Depth(Depth),
    .IdxW (IdxW)
) u_marks_props (
    .track_pick_i(dst_index_i[0] == 1'b0),
    .*
);
bind swl_flow_cmd swl_flow_cmd_props u_cmd_props (
    .track_pick_i(s_cmd_tdata_i.tag[2:0] == 3'd0),
    .*
);
