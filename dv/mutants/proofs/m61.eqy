# When the normal budget holds exactly one read, both arms give the cost.
# The proof takes the small build's two-beat reads, and the argument holds
# for any cost. The mutated compare is the same net as from_normal, so that
# net is left unmatched, else it would cut the partition from normal_avail.
[gold]
read_slang -D SYNTHESIS -I @ROOT@/rtl/common gold.sv --top swl_probe_sched_pace -G Cost=2 -G ReserveBeats=8 -G Period=32
prep -top swl_probe_sched_pace
opt_clean

[gate]
read_slang -D SYNTHESIS -I @ROOT@/rtl/common gate.sv --top swl_probe_sched_pace -G Cost=2 -G ReserveBeats=8 -G Period=32
prep -top swl_probe_sched_pace
opt_clean

[match swl_probe_sched_pace]
gold-nomatch from_normal
gate-nomatch from_normal

[strategy sat]
use sat
depth 1
