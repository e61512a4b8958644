[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D YOSYS -I . -G NumCores=2 -G MaxInFlight=3 --top cb_tbl_fv cb_pkg.sv cb_ram_sp.sv fakeram_256x128.sv cb_tbl.sv cb_tbl_fv.sv
prep -top cb_tbl_fv

[files]
../../../rtl/include/cb_assert.svh
../../../rtl/pkg/cb_pkg.sv
../../../rtl/common/cb_ram_sp.sv
../../../rtl/top/cb_tbl.sv
fakeram_256x128.sv
cb_tbl_fv.sv
