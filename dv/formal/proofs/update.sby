# swl_update at 16 update contexts (the fewest it takes): response order bounded (BMC, 10 cycles),
# and a cover run that reaches two responses and a response after a bucket write
[tasks]
order
reach

[options]
order: mode bmc
order: depth 10
reach: mode cover
reach: depth 24

[engines]
order: abc bmc3
reach: smtbmc yices

[script]
read_slang -D FORMAL -D SWL_UNIT_UPDATE --top swl_update_formal -f props.f swl_update_formal.sv
prep -top swl_update_formal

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
swl_update_formal.sv
