dv/models/al_ram_macro_model.sv
dv/models/fakeram7_256x32.sv
dv/models/fakeram7_64x25.sv
dv/models/fakeram7_64x28.sv
