[tasks]
paths2 prove
paths4 prove
paths8 prove
paths8_pdr pdr
cover

[options]
prove: mode prove
prove: depth 5
pdr: mode prove
paths8: timeout 1200
paths8_pdr: timeout 1200
cover: mode cover
cover: depth 6

[engines]
prove: smtbmc bitwuzla
pdr: abc pdr
cover: smtbmc bitwuzla

[script]
paths2: read_slang -D FORMAL -D YOSYS -I . -G NumPaths=2 --top cb_path_sort_fv cb_pkg.sv cb_path_sort.sv cb_path_sort_fv.sv
paths4: read_slang -D FORMAL -D YOSYS -I . -G NumPaths=4 --top cb_path_sort_fv cb_pkg.sv cb_path_sort.sv cb_path_sort_fv.sv
paths8: read_slang -D FORMAL -D YOSYS -I . -G NumPaths=8 -G MetricWidth=3 --top cb_path_sort_fv cb_pkg.sv cb_path_sort.sv cb_path_sort_fv.sv
paths8_pdr: read_slang -D FORMAL -D YOSYS -I . -G NumPaths=8 -G MetricWidth=3 --top cb_path_sort_fv cb_pkg.sv cb_path_sort.sv cb_path_sort_fv.sv
cover: read_slang -D FORMAL -D YOSYS -I . -G NumPaths=4 --top cb_path_sort_fv cb_pkg.sv cb_path_sort.sv cb_path_sort_fv.sv
prep -top cb_path_sort_fv

[files]
../../../rtl/include/cb_assert.svh
../../../rtl/pkg/cb_pkg.sv
../../../rtl/core/cb_path_sort.sv
cb_path_sort_fv.sv
