[tasks]
order_prove order prove
rate_prove rate prove
order_bmc order bmc
rate_cover rate cover

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 24
cover: mode cover
cover: depth 30

[engines]
prove: abc pdr
bmc: smtbmc yices
cover: smtbmc yices

[script]
order: read_slang -D SYNTHESIS --top al_gearbox_formal -G NONZERO_CHIPS=0 al_pkg.sv al_gearbox.sv al_gearbox_formal.sv
rate: read_slang -D SYNTHESIS --top al_gearbox_formal -G NONZERO_CHIPS=1 al_pkg.sv al_gearbox.sv al_gearbox_formal.sv
prep -top al_gearbox_formal

[files]
rtl/al_pkg.sv
rtl/al_gearbox.sv
dv/formal/gearbox/al_gearbox_formal.sv
