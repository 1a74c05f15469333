# swl_flow_cmd with 2 tenants, keys cut to 3 bits, passes back a cycle after
# admission takes them, free search RAM data and an event FIFO that leaves
# reset with a free fill: bounded to 10 cycles.
[tasks]
bmc

[options]
bmc: mode bmc
bmc: depth 10

[engines]
bmc: smtbmc boolector

[script]
read_slang -D FORMAL --top swl_flow_cmd_formal swl_flow_pkg.sv swl_flow_cmd_pkg.sv swl_flow_formal_pkg.sv swl_fifo.sv swl_skid.sv swl_ram_1r1w.sv swl_flow_cmd_search.sv swl_flow_cmd.sv swl_flow_cmd_props.sv swl_flow_cmd_formal.sv
prep -top swl_flow_cmd_formal
setundef -undriven -anyseq

[files]
../../../../rtl/common/swl_assert.svh
../../../../rtl/flow/swl_flow_pkg.sv
../../../../rtl/flow/swl_flow_cmd_pkg.sv
../../../../rtl/common/swl_fifo.sv
../../../../rtl/common/swl_skid.sv
../../../../rtl/common/swl_ram_1r1w.sv
../../../../rtl/flow/swl_flow_cmd_search.sv
../../../../rtl/flow/swl_flow_cmd.sv
../../../formal/swl_formal.svh
../props/swl_flow_formal_pkg.sv
../props/swl_flow_cmd_props.sv
swl_flow_cmd_formal.sv
