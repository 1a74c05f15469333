# swl_fifo at depths 3 and 4 and swl_skid, 4-bit data, unbounded (k-induction)
[tasks]
depth3
depth4

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
depth3: read_slang -D FORMAL --top swl_fifo_formal -G Depth=3 -f props.f swl_fifo_formal.sv
depth4: read_slang -D FORMAL --top swl_fifo_formal -G Depth=4 -f props.f swl_fifo_formal.sv
prep -top swl_fifo_formal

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
swl_fifo_formal.sv
