[tasks]
bmc
slot
cover

[options]
bmc: mode bmc
bmc: depth 28
slot: mode bmc
slot: depth 28
cover: mode cover
cover: depth 28

[engines]
smtbmc bitwuzla

[script]
bmc: read_slang -DSYNTHESIS -G FRAME_SET=0 --top late_rule_tb al_pkg.sv al_timebase.sv al_scheduler.sv late_rule_tb.sv
slot: read_slang -DSYNTHESIS -G FRAME_SET=1 --top late_rule_tb al_pkg.sv al_timebase.sv al_scheduler.sv late_rule_tb.sv
cover: read_slang -DSYNTHESIS -G FRAME_SET=2 --top late_rule_tb al_pkg.sv al_timebase.sv al_scheduler.sv late_rule_tb.sv
prep -top late_rule_tb

[files]
../../../rtl/al_pkg.sv
../../../rtl/al_timebase.sv
../../../rtl/al_scheduler.sv
late_rule_tb.sv
