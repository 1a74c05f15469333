# swl_probe_sched_drr with 4 participants and a debt of 2 reads, one and two beats a read: unbounded (PDR)
[tasks]
beats1
beats2

[options]
mode prove

# pdr -l takes back the anytime schedule that sby adds to pdr: its choices
# follow the clock, and the same model took from 10 s to over 15 minutes
[engines]
abc pdr -l

[script]
beats1: read_slang -D FORMAL -D SWL_UNIT_DRR --top swl_probe_sched_drr_formal -G N=4 -G Cost=1 -f props.f swl_probe_sched_drr_formal.sv
beats2: read_slang -D FORMAL -D SWL_UNIT_DRR --top swl_probe_sched_drr_formal -G N=4 -G Cost=2 -f props.f swl_probe_sched_drr_formal.sv
prep -top swl_probe_sched_drr_formal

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
swl_probe_sched_drr_formal.sv
