# Frame control underrun flag reset

[gold]
read_slang -D SYNTHESIS --top al_frame_ctrl @GOLD@/rtl/al_pkg.sv @GOLD@/rtl/al_frame_ctrl.sv
prep -top al_frame_ctrl
memory_map

[gate]
read_slang -D SYNTHESIS --top al_frame_ctrl @GATE@/rtl/al_pkg.sv @GATE@/rtl/al_frame_ctrl.sv
prep -top al_frame_ctrl
memory_map

# Completion state proved as one sequential partition
[match *]
gold-nomatch cmpl_valid_*
gold-nomatch cmpl_underrun_*

# Induction first for the partitions with no unpaired state, then PDR for the rest
[strategy induct]
use sat
depth 2
timeout 20

[strategy pdr]
use sby
engine abc pdr
