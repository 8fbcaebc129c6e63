[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc yices
cover: smtbmc bitwuzla

[script]
read_slang --top ctg_out_list_formal ctg_pkg.sv ctg_fifo_sync_model.sv ctg_skid_buffer.sv ctg_out_list.sv ctg_out_list_formal.sv
prep -top ctg_out_list_formal

[files]
../../rtl/pkg/ctg_pkg.sv
ctg_fifo_sync_model.sv
../../rtl/common/ctg_skid_buffer.sv
../../rtl/out/ctg_out_list.sv
ctg_out_list_formal.sv
