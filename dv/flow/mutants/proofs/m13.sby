# Every search starts by clearing the group count, the count only moves
# while a search runs, and only a running search reads it, so its reset value
# never reaches an output. The miter runs the search against its copy with the
# m13 mutant from a common reset, the flops without reset equal at the start,
# and asserts equal outputs and equal state, with the group count either
# equal or at its two reset values before the first search. The group and
# parent RAMs and the meta FIFO are replaced by shells whose outputs are free
# inputs of the miter, shared by both copies. That is what two copies with
# the same contents give when all their inputs are the same, and the miter
# asserts that.
# Basecase and k-induction at depth 2.
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -I @ROOT@/rtl/common @ROOT@/rtl/flow/swl_flow_pkg.sv @ROOT@/rtl/flow/swl_flow_cmd_pkg.sv m13_fifo.sv m13_ram.sv gold.sv gate.sv m13_miter.sv --top m13_miter
prep -top m13_miter
check -assert

[files]
gold.sv
gate.sv
m13_fifo.sv
m13_ram.sv
m13_miter.sv
