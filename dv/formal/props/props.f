+incdir+${SWL_ROOT}/dv/formal
${SWL_ROOT}/dv/formal/props/swl_free_list_props.sv
${SWL_ROOT}/dv/formal/props/swl_fifo_props.sv
${SWL_ROOT}/dv/formal/props/swl_skid_props.sv
${SWL_ROOT}/dv/formal/props/swl_rr_arb_props.sv
${SWL_ROOT}/dv/formal/props/swl_probe_sched_drr_props.sv
${SWL_ROOT}/dv/formal/props/swl_read_tracker_props.sv
${SWL_ROOT}/dv/formal/props/swl_update_props.sv
${SWL_ROOT}/dv/formal/props/swl_props_bind.sv
