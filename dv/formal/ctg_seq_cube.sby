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
read_slang --top ctg_seq_cube_formal ctg_pkg.sv ctg_regs_pkg.sv ctg_seq_pkg.sv ctg_seq_abort.sv ctg_seq_frames.sv ctg_seq_cube.sv ctg_seq_backend.sv ctg_seq_cube_formal.sv
prep -top ctg_seq_cube_formal

[files]
../../rtl/pkg/ctg_pkg.sv
../../rtl/pkg/ctg_regs_pkg.sv
../../rtl/seq/ctg_seq_pkg.sv
../../rtl/seq/ctg_seq_abort.sv
../../rtl/seq/ctg_seq_frames.sv
../../rtl/seq/ctg_seq_cube.sv
../../rtl/seq/ctg_seq_backend.sv
ctg_seq_cube_formal.sv
