# RS solver length-change compare width

[gold]
read_slang -D SYNTHESIS --top al_rx_rs_bm @GOLD@/rtl/al_pkg.sv @GOLD@/rtl/rx/al_rx_rs_pkg.sv @GOLD@/rtl/rx/al_rx_rs_bm.sv
prep -top al_rx_rs_bm
memory_map

[gate]
read_slang -D SYNTHESIS --top al_rx_rs_bm @GATE@/rtl/al_pkg.sv @GATE@/rtl/rx/al_rx_rs_pkg.sv @GATE@/rtl/rx/al_rx_rs_bm.sv
prep -top al_rx_rs_bm
memory_map

[strategy pdr]
use sby
engine abc pdr
