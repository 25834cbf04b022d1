[tasks]
small
lead
cover
cover_response

[options]
small: mode prove
small: depth 2
lead: mode prove
lead: depth 2
cover: mode cover
cover: depth 30
cover_response: mode cover
cover_response: depth 30

[engines]
smtbmc bitwuzla

[script]
small: read_slang -DSYNTHESIS --top late_rule_tb al_pkg.sv al_timebase.sv al_scheduler.sv late_rule_tb.sv
lead: read_slang -DSYNTHESIS -G TIME_BITS=18 -G LEAD_BITS=7 -G LEAD_FIXED_CYCLES=128 --top late_rule_tb al_pkg.sv al_timebase.sv al_scheduler.sv late_rule_tb.sv
cover: read_slang -DSYNTHESIS -G FRAME_MODES=7 --top late_rule_tb al_pkg.sv al_timebase.sv al_scheduler.sv late_rule_tb.sv
cover_response: read_slang -DSYNTHESIS -G FRAME_MODES=10 --top late_rule_tb al_pkg.sv al_timebase.sv al_scheduler.sv late_rule_tb.sv
prep -top late_rule_tb

[files]
../../../rtl/al_pkg.sv
../../../rtl/al_timebase.sv
../../../rtl/al_scheduler.sv
late_rule_tb.sv
