+incdir+include
pkg/cb_pkg.sv
pkg/cb_rom_pkg.sv
common/cb_ram_sp.sv
common/cb_ram_2p.sv
common/cb_clock_gate.sv
common/cb_reset_sync.sv
common/cb_fifo.sv
top/cb_csr.sv
top/cb_tbl.sv
