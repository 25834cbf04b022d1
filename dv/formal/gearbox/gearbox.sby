[tasks]
prove
bmc
cover

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 30
cover: mode cover
cover: depth 30

[engines]
prove: abc pdr
bmc: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS --top al_gearbox_formal al_pkg.sv al_gearbox.sv al_gearbox_check.sv al_gearbox_formal.sv
prep -top al_gearbox_formal

[files]
../../../rtl/al_pkg.sv
../../../rtl/al_gearbox.sv
al_gearbox_check.sv
al_gearbox_formal.sv
