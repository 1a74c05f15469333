# A further round that finds three rounds in the buffer goes through the RAM
# instead of the bypass. The buffer holds those three while the RAM read takes
# its cycle, so the output is the same. The miter runs both copies from a
# common reset with four contexts, an arrival queue of four and full-width
# rounds, and asserts equal outputs, equal queued rounds in order and the
# pointer invariants of each copy. Basecase and k-induction at depth 2.
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -I @ROOT@/rtl/common @ROOT@/rtl/common/swl_lpm_pkg.sv @ROOT@/rtl/common/swl_fifo.sv @ROOT@/rtl/common/swl_ram_1r1w.sv gold.sv gate.sv m50_miter.sv --top m50_miter
prep -top m50_miter
check -assert

[files]
gold.sv
gate.sv
m50_miter.sv
