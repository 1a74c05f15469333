# swl_flow_completion with 2 tenants and 32 result entries (the free list's
# smallest size). Every property bounded to 11 cycles, and the stream, release
# and credit properties unbounded (PDR).
[tasks]
bmc
credits

[options]
bmc: mode bmc
bmc: depth 11
credits: mode prove

[engines]
bmc: abc bmc3
credits: abc pdr

[script]
read_slang -D FORMAL -D SWL_UNIT_FLOW_COMPLETION --top swl_flow_completion_formal -f props.f swl_flow_completion_formal.sv
prep -top swl_flow_completion_formal
credits: chformal -remove swl_flow_completion_formal/u_props.Tracked* swl_flow_completion_formal/u_props.SentOnlyHeld swl_flow_completion_formal/u_props.gen_wait*

[files]
../../../../rtl/common/swl_assert.svh
../../../../rtl/flow/swl_flow_pkg.sv
../../../../rtl/common/swl_rr_arb.sv
../../../../rtl/common/swl_fifo.sv
../../../../rtl/common/swl_ingress_queues.sv
../../../../rtl/common/swl_skid.sv
../../../../rtl/common/swl_free_list.sv
../../../../rtl/common/swl_ram_1r1w.sv
../../../../rtl/flow/swl_flow_admission.sv
../../../../rtl/flow/swl_flow_completion.sv
../../../formal/swl_formal.svh
../props/swl_flow_admission_props.sv
../props/swl_flow_completion_props.sv
props.f
swl_flow_completion_formal.sv
