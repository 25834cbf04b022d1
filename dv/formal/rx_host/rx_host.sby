[tasks]
buffers
records
order_status
order_time
order_path
cover

[options]
buffers: mode prove
records: mode prove
order_status: mode prove
order_time: mode prove
order_path: mode prove
cover: mode cover
cover: depth 30

[engines]
buffers: abc pdr
records: abc pdr
order_status: abc pdr
order_time: abc pdr
order_path: abc pdr
cover: smtbmc yices

[script]
buffers: read_slang -D SYNTHESIS --top al_rx_host_formal al_pkg.sv al_rx_pkg.sv al_ram_sp.sv fakeram7_256x32.sv al_ahb_slave.sv al_irq_bank.sv al_rx_regfile.sv al_rx_records.sv al_rx_buf.sv al_rx_host.sv al_rx_ctrl.sv al_rx_host_check.sv al_rx_host_formal.sv
records: read_slang -D SYNTHESIS --top al_rx_host_formal al_pkg.sv al_rx_pkg.sv al_ram_sp.sv fakeram7_256x32.sv al_ahb_slave.sv al_irq_bank.sv al_rx_regfile.sv al_rx_records.sv al_rx_buf.sv al_rx_host.sv al_rx_ctrl.sv al_rx_host_check.sv al_rx_host_formal.sv
order_status: read_slang -D SYNTHESIS -G RECORD_READS=17 --top al_rx_host_formal al_pkg.sv al_rx_pkg.sv al_ram_sp.sv fakeram7_256x32.sv al_ahb_slave.sv al_irq_bank.sv al_rx_regfile.sv al_rx_records.sv al_rx_buf.sv al_rx_host.sv al_rx_ctrl.sv al_rx_host_check.sv al_rx_host_formal.sv
order_time: read_slang -D SYNTHESIS -G RECORD_READS=2 --top al_rx_host_formal al_pkg.sv al_rx_pkg.sv al_ram_sp.sv fakeram7_256x32.sv al_ahb_slave.sv al_irq_bank.sv al_rx_regfile.sv al_rx_records.sv al_rx_buf.sv al_rx_host.sv al_rx_ctrl.sv al_rx_host_check.sv al_rx_host_formal.sv
order_path: read_slang -D SYNTHESIS -G RECORD_READS=12 --top al_rx_host_formal al_pkg.sv al_rx_pkg.sv al_ram_sp.sv fakeram7_256x32.sv al_ahb_slave.sv al_irq_bank.sv al_rx_regfile.sv al_rx_records.sv al_rx_buf.sv al_rx_host.sv al_rx_ctrl.sv al_rx_host_check.sv al_rx_host_formal.sv
cover: read_slang -D SYNTHESIS --top al_rx_host_formal al_pkg.sv al_rx_pkg.sv al_ram_sp.sv fakeram7_256x32.sv al_ahb_slave.sv al_irq_bank.sv al_rx_regfile.sv al_rx_records.sv al_rx_buf.sv al_rx_host.sv al_rx_ctrl.sv al_rx_host_check.sv al_rx_host_formal.sv
prep -top al_rx_host_formal
buffers: chformal -assert -remove c:u_check.a_end_* c:u_check.a_order_* c:a_event_*
records: chformal -assert -remove c:u_check.a_own_* c:u_check.a_order_*
order_status: chformal -assert -remove c:u_check.a_own_* c:u_check.a_end_* c:a_event_*
order_time: chformal -assert -remove c:u_check.a_own_* c:u_check.a_end_* c:a_event_*
order_path: chformal -assert -remove c:u_check.a_own_* c:u_check.a_end_* c:a_event_*

[files]
../../../rtl/al_pkg.sv
../../../rtl/rx/al_rx_pkg.sv
../../../rtl/al_ram_sp.sv
fakeram7_256x32.sv
../../../rtl/al_ahb_slave.sv
../../../rtl/al_irq_bank.sv
../../../rtl/rx/al_rx_regfile.sv
../../../rtl/rx/al_rx_records.sv
../../../rtl/rx/al_rx_buf.sv
../../../rtl/rx/al_rx_host.sv
../../../rtl/rx/al_rx_ctrl.sv
al_rx_host_check.sv
al_rx_host_formal.sv
