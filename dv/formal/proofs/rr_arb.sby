# swl_rr_arb with 4 and 5 requesters, unbounded (PDR)
[tasks]
n4
n5

[options]
mode prove
depth 3

# pdr -l takes back the anytime schedule that sby adds to pdr: its choices
# follow the clock, and the same model took from 10 s to over 15 minutes
[engines]
abc pdr -l

[script]
n4: read_slang -D FORMAL --top swl_rr_arb_formal -G N=4 -f props.f swl_rr_arb_formal.sv
n5: read_slang -D FORMAL --top swl_rr_arb_formal -G N=5 -f props.f swl_rr_arb_formal.sv
prep -top swl_rr_arb_formal

[files]
../../../rtl/common/swl_assert.svh
../../../rtl/common/swl_lpm_pkg.sv
../../../rtl/common/swl_free_list.sv
../../../rtl/common/swl_fifo.sv
../../../rtl/common/swl_skid.sv
../../../rtl/common/swl_rr_arb.sv
../../../rtl/units/swl_probe_sched_drr.sv
../../../rtl/common/swl_ram_1r1w.sv
../../../rtl/units/swl_read_tracker_compare.sv
../../../rtl/units/swl_read_tracker.sv
../../../rtl/units/swl_update_arb.sv
../../../rtl/units/swl_update_check.sv
../../../rtl/units/swl_update_fence.sv
../../../rtl/units/swl_update_write.sv
../../../rtl/units/swl_update_retire.sv
../../../rtl/units/swl_update_turn.sv
../../../rtl/units/swl_update_ctx.sv
../../../rtl/units/swl_update.sv
../swl_formal.svh
../props/swl_free_list_props.sv
../props/swl_fifo_props.sv
../props/swl_skid_props.sv
../props/swl_rr_arb_props.sv
../props/swl_probe_sched_drr_props.sv
../props/swl_read_tracker_props.sv
../props/swl_update_props.sv
../props/swl_props_bind.sv
props.f
swl_rr_arb_formal.sv
