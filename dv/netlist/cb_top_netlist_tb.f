+incdir+../tb/top
../../rtl/pkg/cb_pkg.sv
../../rtl/pkg/cb_rom_pkg.sv
../../rtl/macro_models/fakeram_256x128.sv
../../rtl/macro_models/fakeram7_256x32.sv
../../rtl/macro_models/fakeregfile_64x64.sv
cb_top.sv
../tb/top/cb_top_tb_mem.sv
../tb/top/cb_top_tb.sv
