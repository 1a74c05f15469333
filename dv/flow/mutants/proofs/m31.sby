# The APB write flag is read only while an access is decoded, and the
# decoded flag is set only by the capture, which loads the write flag in the
# same cycle, so its reset value never reaches an output. The miter runs the
# small build's register file against its copy with the m31 mutant from a
# common reset, the flops without reset equal at the start, and asserts equal
# outputs and equal state, with the write flag equal while an access is
# decoded. The assertions name every flop of the register file and of its
# statistics counters, so one step of k-induction is enough.
# Every input of the register file must be an input of the miter. A port
# left open is free in each copy on its own, so the proof fails for a reason
# that is not the mutant, and check -assert stops it there instead.
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -I @ROOT@/rtl/common @ROOT@/rtl/flow/swl_flow_pkg.sv @ROOT@/rtl/flow/swl_flow_regs_stats.sv gold.sv gate.sv m31_miter.sv --top m31_miter
prep -top m31_miter
check -assert

[files]
gold.sv
gate.sv
m31_miter.sv
