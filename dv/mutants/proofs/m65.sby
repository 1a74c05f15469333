# The subject's window register is loaded in every cycle after reset, and a
# scan compares it two cycles after its start at the earliest, so its reset
# value never reaches a result. The miter asserts equal outputs and equal
# flops but for that register and the window ends registered from it, from a
# common reset in the first cycle. Basecase to 12 cycles, the scan of the
# small build being 5, and k-induction at the same depth.
[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -I @ROOT@/rtl/common @ROOT@/rtl/common/swl_lpm_pkg.sv @ROOT@/rtl/units/swl_regs_overlap.sv gold.sv gate.sv m65_miter.sv --top m65_miter
prep -top m65_miter
check -assert

[files]
gold.sv
gate.sv
m65_miter.sv
