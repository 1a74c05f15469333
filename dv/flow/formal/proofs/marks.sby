# swl_flow_age with 16 slots per way, 2 tenants, the 16-entry mark buffer and
# sweep intervals up to 7, every property unbounded (k-induction). The base
# case ends before the 16 cycles of initialization, so a planted fault fails
# the induction step without a trace; bmc4 runs 4 slots per way for 30
# cycles to give one.
[tasks]
prove
bmc4

[options]
prove: mode prove
prove: depth 4
bmc4: mode bmc
bmc4: depth 30

[engines]
smtbmc yices

[script]
prove: read_slang -D FORMAL --top swl_flow_age_formal swl_flow_pkg.sv swl_fifo.sv swl_ram_1r1w.sv swl_flow_age_marks.sv swl_flow_age_sweep.sv swl_flow_age.sv swl_flow_age_marks_props.sv swl_flow_age_formal.sv
bmc4: read_slang -D FORMAL --top swl_flow_age_formal -G Depth=4 swl_flow_pkg.sv swl_fifo.sv swl_ram_1r1w.sv swl_flow_age_marks.sv swl_flow_age_sweep.sv swl_flow_age.sv swl_flow_age_marks_props.sv swl_flow_age_formal.sv
prep -top swl_flow_age_formal

[files]
../../../../rtl/common/swl_assert.svh
../../../../rtl/flow/swl_flow_pkg.sv
../../../../rtl/common/swl_fifo.sv
../../../../rtl/common/swl_ram_1r1w.sv
../../../../rtl/flow/swl_flow_age_marks.sv
../../../../rtl/flow/swl_flow_age_sweep.sv
../../../../rtl/flow/swl_flow_age.sv
../../../formal/swl_formal.svh
../props/swl_flow_age_marks_props.sv
swl_flow_age_formal.sv
