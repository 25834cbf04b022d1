# Pulse shaper load flag reset

[gold]
read_slang -D SYNTHESIS --top al_pulse_shaper_contract @GOLD@/rtl/al_pkg.sv @GOLD@/rtl/al_coef_rom.sv @GOLD@/rtl/al_pulse_shaper.sv @HERE@/al_pulse_shaper_contract.sv
prep -top al_pulse_shaper_contract
flatten
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS --top al_pulse_shaper_contract @GATE@/rtl/al_pkg.sv @GATE@/rtl/al_coef_rom.sv @GATE@/rtl/al_pulse_shaper.sv @HERE@/al_pulse_shaper_contract.sv
prep -top al_pulse_shaper_contract
flatten
memory_map
opt_clean

# Load rule and row copy proved as one sequential partition
[match *]
gold-nomatch contract_*
gold-nomatch u_dut.i_frame_start
gold-nomatch u_dut.load_*
gold-nomatch u_dut.write_group_*
gold-nomatch u_dut.next_coef_r
gold-nomatch u_dut.rom_coef*
gold-nomatch u_dut.u_coef_rom.*

[strategy pdr]
use sby
engine abc pdr
