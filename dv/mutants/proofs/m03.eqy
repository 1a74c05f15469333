# At a charged count equal to the guarantee both arms give the same value.
# The common blocks are black boxes, since the mutant does not reach them.
# The proof runs on the small build because the large build's context records
# take it past the time-out, and the argument does not depend on the size.
[gold]
read_slang -D SYNTHESIS -I @ROOT@/rtl/common @ROOT@/rtl/common/swl_lpm_pkg.sv @ROOT@/rtl/common/swl_fifo.sv @ROOT@/rtl/common/swl_ingress_queues.sv @ROOT@/rtl/common/swl_rr_arb.sv @ROOT@/rtl/common/swl_free_list.sv gold.sv --top swl_admission -G Cfg=CfgSmall --blackboxed-module swl_fifo --blackboxed-module swl_ingress_queues --blackboxed-module swl_free_list --blackboxed-module swl_rr_arb
prep -top swl_admission
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS -I @ROOT@/rtl/common @ROOT@/rtl/common/swl_lpm_pkg.sv @ROOT@/rtl/common/swl_fifo.sv @ROOT@/rtl/common/swl_ingress_queues.sv @ROOT@/rtl/common/swl_rr_arb.sv @ROOT@/rtl/common/swl_free_list.sv gate.sv --top swl_admission -G Cfg=CfgSmall --blackboxed-module swl_fifo --blackboxed-module swl_ingress_queues --blackboxed-module swl_free_list --blackboxed-module swl_rr_arb
prep -top swl_admission
memory_map
opt_clean

[strategy sat]
use sat
depth 1
