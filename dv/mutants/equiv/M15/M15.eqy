# Conv encoder tail flag reset

[gold]
read_slang -D SYNTHESIS --top al_conv_enc @GOLD@/rtl/al_pkg.sv @GOLD@/rtl/al_conv_enc.sv
prep -top al_conv_enc

[gate]
read_slang -D SYNTHESIS --top al_conv_enc @GATE@/rtl/al_pkg.sv @GATE@/rtl/al_conv_enc.sv
prep -top al_conv_enc

# Work counter state proved as one sequential partition
[match *]
gold-nomatch work_tail_*
gold-nomatch work_cnt_*
gold-nomatch work_section_*
gold-nomatch work_done
gold-nomatch step

[strategy pdr]
use sby
engine abc pdr
