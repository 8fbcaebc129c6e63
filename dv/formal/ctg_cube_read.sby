[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang --top ctg_cube_read_formal ctg_pkg.sv ctg_cube_pkg.sv ctg_ram_1r1w.sv ctg_fifo_sync.sv ctg_skid_buffer.sv ctg_cube_read.sv ctg_cube_read_formal.sv
prep -top ctg_cube_read_formal

[files]
../../rtl/pkg/ctg_pkg.sv
../../rtl/cube/ctg_cube_pkg.sv
../../rtl/common/ctg_ram_1r1w.sv
../../rtl/common/ctg_fifo_sync.sv
../../rtl/common/ctg_skid_buffer.sv
../../rtl/cube/ctg_cube_read.sv
ctg_cube_read_formal.sv
