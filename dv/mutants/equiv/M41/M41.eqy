# Slot sequence warm-up check

[gold]
read_slang -D SYNTHESIS --top al_slot_seq @GOLD@/rtl/al_pkg.sv @GOLD@/rtl/al_slot_seq.sv
prep -top al_slot_seq
memory_map

[gate]
read_slang -D SYNTHESIS --top al_slot_seq @GATE@/rtl/al_pkg.sv @GATE@/rtl/al_slot_seq.sv
prep -top al_slot_seq
memory_map

[strategy pdr]
use sby
engine abc pdr
