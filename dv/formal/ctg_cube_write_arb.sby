[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang --top ctg_cube_write_arb_formal ctg_pkg.sv ctg_cube_pkg.sv ctg_cube_queue.sv ctg_skid_buffer.sv ctg_cube_write_arb.sv ctg_cube_write_arb_formal.sv
prep -top ctg_cube_write_arb_formal

[files]
../../rtl/pkg/ctg_pkg.sv
../../rtl/cube/ctg_cube_pkg.sv
../../rtl/cube/ctg_cube_queue.sv
../../rtl/common/ctg_skid_buffer.sv
../../rtl/cube/ctg_cube_write_arb.sv
ctg_cube_write_arb_formal.sv
