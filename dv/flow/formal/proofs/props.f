swl_flow_pkg.sv
swl_rr_arb.sv
swl_fifo.sv
swl_ingress_queues.sv
swl_skid.sv
swl_free_list.sv
swl_ram_1r1w.sv
swl_flow_admission.sv
swl_flow_completion.sv
swl_flow_admission_props.sv
swl_flow_completion_props.sv
