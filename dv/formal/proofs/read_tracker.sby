# swl_read_tracker at 32 slots, one and two beats a bucket: unbounded (k-induction),
# and a cover run that reaches a hop's release and a slot taken twice
[tasks]
beats1
beats2
reach

[options]
beats1: mode prove
beats2: mode prove
depth 4
reach: mode cover
reach: depth 16

[engines]
smtbmc yices

[script]
beats1: read_slang -D FORMAL -D SWL_UNIT_READ_TRACKER --top swl_read_tracker_formal -G Beats=1 -f props.f swl_read_tracker_formal.sv
beats2: read_slang -D FORMAL -D SWL_UNIT_READ_TRACKER --top swl_read_tracker_formal -G Beats=2 -f props.f swl_read_tracker_formal.sv
reach: read_slang -D FORMAL -D SWL_UNIT_READ_TRACKER --top swl_read_tracker_formal -G Beats=2 -f props.f swl_read_tracker_formal.sv
prep -top swl_read_tracker_formal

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
swl_read_tracker_formal.sv
