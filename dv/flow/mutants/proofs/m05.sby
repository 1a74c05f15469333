# The sweeper's cancel flag is cleared in the data cycle of every visit, so
# its reset value never reaches an output. The miter runs the small build's
# sweeper against its copy with the m05 mutant from a common reset, the flops
# without reset equal at the start, and asserts equal outputs and equal state
# but for the cancel flag, which must be equal in the commit cycle. Basecase
# and k-induction at depth 6, which reaches the commit of a first visit.
# Every input of the sweeper must be an input of the miter. A port left open
# is free in each copy on its own, so the proof fails for a reason that is not
# the mutant, and check -assert stops it there instead.
[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -I @ROOT@/rtl/common @ROOT@/rtl/flow/swl_flow_pkg.sv gold.sv gate.sv m05_miter.sv --top m05_miter
prep -top m05_miter
check -assert

[files]
gold.sv
gate.sv
m05_miter.sv
