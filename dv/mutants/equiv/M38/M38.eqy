# Slot timer compare flag reset

[gold]
read_slang -D SYNTHESIS --top al_slot_timer @GOLD@/rtl/al_pkg.sv @GOLD@/rtl/al_slot_seq.sv @GOLD@/rtl/al_slot_timer.sv
prep -flatten -top al_slot_timer
memory_map

[gate]
read_slang -D SYNTHESIS --top al_slot_timer @GATE@/rtl/al_pkg.sv @GATE@/rtl/al_slot_seq.sv @GATE@/rtl/al_slot_timer.sv
prep -flatten -top al_slot_timer
memory_map

# Compare flag and step proved as one sequential partition
[match *]
gold-nomatch reach_*
gold-nomatch step_*
gold-nomatch ready_hist_*
gold-nomatch compare_valid
gold-nomatch u_slot_seq.i_step

# Induction first for the partitions with no unpaired state, then PDR for the rest
[strategy induct]
use sat
depth 2
timeout 20

[strategy pdr]
use sby
engine abc pdr
