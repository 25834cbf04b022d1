[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 28
cover: mode cover
cover: depth 28

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS --top late_rule_tb al_pkg.sv al_timebase.sv al_scheduler.sv late_rule_tb.sv
prep -top late_rule_tb

[files]
../../../rtl/al_pkg.sv
../../../rtl/al_timebase.sv
../../../rtl/al_scheduler.sv
late_rule_tb.sv
