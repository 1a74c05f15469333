# At a sum equal to the floor both arms give the floor
[gold]
read_slang -D SYNTHESIS -I @ROOT@/rtl/common @ROOT@/rtl/common/swl_lpm_pkg.sv gold.sv --top swl_probe_sched_drr
prep -top swl_probe_sched_drr
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS -I @ROOT@/rtl/common @ROOT@/rtl/common/swl_lpm_pkg.sv gate.sv --top swl_probe_sched_drr
prep -top swl_probe_sched_drr
memory_map
opt_clean

[strategy sat]
use sat
depth 5
