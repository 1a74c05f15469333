# A turn with no slot left and a turn with one slot left both end at their
# next slot, and a cycle without a slot loads the quantum, so the reset value
# 0 of the slots left acts as 1. The miter runs the small build's admission
# against its copy with the m03 mutant from a common reset, the flops without
# reset equal at the start, and asserts equal outputs and equal state, with
# the slots left either equal or 1 in the original and 0 in the copy. The
# assertions name every flop of admission, of its shared ingress queues and
# of its arbiter, so one step of k-induction is enough, and deeper steps took
# past ten minutes.
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -I @ROOT@/rtl/common @ROOT@/rtl/flow/swl_flow_pkg.sv @ROOT@/rtl/common/swl_fifo.sv @ROOT@/rtl/common/swl_ingress_queues.sv @ROOT@/rtl/common/swl_rr_arb.sv gold.sv gate.sv m03_miter.sv --top m03_miter
prep -top m03_miter
check -assert

[files]
gold.sv
gate.sv
m03_miter.sv
