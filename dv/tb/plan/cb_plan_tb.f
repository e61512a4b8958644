+incdir+../../../rtl/include
../../../rtl/pkg/cb_pkg.sv
../../../rtl/pkg/cb_rom_pkg.sv
../../../rtl/common/cb_ram_2p.sv
../../../rtl/core/cb_plan_frozen.sv
../../../rtl/core/cb_plan_info.sv
../../../rtl/core/cb_plan_tree.sv
../../../rtl/core/cb_plan.sv
cb_plan_tb.sv
