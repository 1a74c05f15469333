# swl_flow_completion with 2 tenants. All properties bounded to 11 cycles at
# 32 result entries, the stream, release and credit properties unbounded at 32
# (PDR), and the order properties unbounded at 8 entries (k-induction), where
# the buffer fills and refills. Task orderbmc checks the order model without
# its invariants to 13 cycles, for traces of faults that the induction only
# reports as an induction failure.
[tasks]
bmc
order
orderbmc
fill
credits

[options]
bmc: mode bmc
bmc: depth 11
order: mode prove
order: depth 2
orderbmc: mode bmc
orderbmc: depth 13
fill: mode cover
fill: depth 16
credits: mode prove

# pdr -l takes back the anytime schedule that sby adds to pdr: its choices
# follow the clock, and the same model took from 10 s to over 15 minutes
[engines]
bmc: abc bmc3
order: smtbmc bitwuzla
orderbmc: abc bmc3
fill: smtbmc yices
credits: abc pdr -l

[script]
bmc: read_slang -D FORMAL -D SWL_UNIT_FLOW_COMPLETION --top swl_flow_completion_formal -f props.f swl_flow_completion_formal.sv
credits: read_slang -D FORMAL -D SWL_UNIT_FLOW_COMPLETION --top swl_flow_completion_formal -f props.f swl_flow_completion_formal.sv
order: read_slang -D FORMAL -D SWL_UNIT_FLOW_COMPLETION --top swl_flow_completion_formal -G Entries=8 -G OrderOnly=1 -f props.f swl_flow_completion_formal.sv
orderbmc: read_slang -D FORMAL -D SWL_UNIT_FLOW_COMPLETION --top swl_flow_completion_formal -G Entries=8 -G OrderOnly=1 -f props.f swl_flow_completion_formal.sv
fill: read_slang -D FORMAL -D SWL_UNIT_FLOW_COMPLETION --top swl_flow_completion_formal -G Entries=8 -G OrderOnly=1 -f props.f swl_flow_completion_formal.sv
prep -top swl_flow_completion_formal
credits: chformal -remove swl_flow_completion_formal/u_props.Tracked* swl_flow_completion_formal/u_props.SentOnlyHeld swl_flow_completion_formal/u_props.gen_wait*
order: chformal -remove swl_flow_completion_formal/u_props.gen_wait* swl_flow_completion_formal/u_props.Credit* swl_flow_completion_formal/u_props.ResultHeld
fill: chformal -remove swl_flow_completion_formal/u_props.gen_wait* swl_flow_completion_formal/u_props.Credit* swl_flow_completion_formal/u_props.ResultHeld
orderbmc: chformal -remove swl_flow_completion_formal/u_props.gen_wait* swl_flow_completion_formal/u_props.Credit* swl_flow_completion_formal/u_props.ResultHeld swl_flow_completion_formal/gen_invariants.*

# Order does not depend on credits, so the order proof lets the credit check
# pass or hold back each tenant freely, which covers every credit state
order: cutpoint swl_flow_completion_formal/u_dut.credit_free
orderbmc: cutpoint swl_flow_completion_formal/u_dut.credit_free
fill: cutpoint swl_flow_completion_formal/u_dut.credit_free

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
