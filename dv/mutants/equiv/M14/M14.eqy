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

[strategy pdr]
use sby
engine abc pdr
