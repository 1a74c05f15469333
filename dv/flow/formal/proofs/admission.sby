# swl_flow_admission with 2 tenants and 8 result entries, quotas changing as
# the register file allows. The slot split and drain rules unbounded (PDR)
# with weights up to 3, the quota rules and the whole command turn
# (CmdTurnKept) bounded to 16 cycles with any weight, and lookup order bounded
# to 12 cycles with 4-bit keys. quotapdr proves the quota rules unbounded with
# weights up to 3 in about 12 minutes, too long for make flow-formal.
# CmdTurnKept did not close in 30 minutes of PDR, so slots leaves it out.
[tasks]
slots
quota
order
quotapdr

[options]
slots: mode prove
quota: mode bmc
quota: depth 16
quotapdr: mode prove
order: mode bmc
order: depth 12

# pdr -l takes back the anytime schedule that sby adds to pdr: its choices
# follow the clock, and the same model took from 10 s to over 15 minutes
[engines]
slots: abc pdr -l
quota: abc bmc3
order: abc bmc3
quotapdr: abc pdr -l

[script]
slots: read_slang -D FORMAL -D SWL_UNIT_FLOW_ADMISSION --top swl_flow_admission_formal -G WeightMax=3 -f props.f swl_flow_admission_formal.sv
quotapdr: read_slang -D FORMAL -D SWL_UNIT_FLOW_ADMISSION --top swl_flow_admission_formal -G WeightMax=3 -f props.f swl_flow_admission_formal.sv
quota: read_slang -D FORMAL -D SWL_UNIT_FLOW_ADMISSION --top swl_flow_admission_formal -f props.f swl_flow_admission_formal.sv
order: read_slang -D FORMAL -D SWL_UNIT_FLOW_ADMISSION --top swl_flow_admission_formal -G KeyBits=4 -f props.f swl_flow_admission_formal.sv
prep -top swl_flow_admission_formal
quota: chformal -remove swl_flow_admission_formal/u_props.Lookup*
quotapdr: chformal -remove swl_flow_admission_formal/u_props.Lookup* swl_flow_admission_formal/u_props.Cmd* swl_flow_admission_formal/u_props.No*
slots: chformal -remove swl_flow_admission_formal/u_props.CmdTurnKept swl_flow_admission_formal/u_props.BufferNeverOver swl_flow_admission_formal/u_props.ChargeWithinRule swl_flow_admission_formal/u_props.TenantWithinLimit swl_flow_admission_formal/u_props.Shared* swl_flow_admission_formal/u_props.Lookup*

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
swl_flow_admission_formal.sv
swl_flow_completion_formal.sv
