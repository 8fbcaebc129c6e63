[tasks]
small
built
cover_wb
cover_list

[options]
small: mode prove
small: depth 3
built: mode prove
built: depth 3
cover_wb: mode cover
cover_wb: depth 90
cover_list: mode cover
cover_list: depth 70
cover_wb: skip 75
cover_list: skip 58
cover_wb: vcd off
cover_list: vcd off

[engines]
small: smtbmc yices
built: smtbmc yices
cover_wb: smtbmc bitwuzla
cover_list: smtbmc bitwuzla

[script]
small: read_slang --top ctg_cube_counts_formal -G CHANNEL_DEPTH=1 ctg_pkg.sv ctg_cube_pkg.sv ctg_onehot_pick.sv ctg_ram_1r1w_macro.sv ctg_ram_1r1w.sv ctg_fifo_sync.sv ctg_skid_buffer.sv ctg_cube_queue.sv ctg_cube_fe_in.sv ctg_cube_issue.sv ctg_cube_wb_in.sv ctg_cube_read.sv ctg_cube_write_arb.sv ctg_cube.sv ctg_cube_counts_formal.sv
built: read_slang --top ctg_cube_counts_formal -G CHANNEL_DEPTH=4 -G TAG_DEPTH=64 ctg_pkg.sv ctg_cube_pkg.sv ctg_onehot_pick.sv ctg_ram_1r1w_macro.sv ctg_ram_1r1w.sv ctg_fifo_sync.sv ctg_skid_buffer.sv ctg_cube_queue.sv ctg_cube_fe_in.sv ctg_cube_issue.sv ctg_cube_wb_in.sv ctg_cube_read.sv ctg_cube_write_arb.sv ctg_cube.sv ctg_cube_counts_formal.sv
cover_wb: read_slang --top ctg_cube_counts_formal -G CHANNEL_DEPTH=4 -G HELPERS=0 -G FILL=1 ctg_pkg.sv ctg_cube_pkg.sv ctg_onehot_pick.sv ctg_ram_1r1w_macro.sv ctg_ram_1r1w.sv ctg_fifo_sync.sv ctg_skid_buffer.sv ctg_cube_queue.sv ctg_cube_fe_in.sv ctg_cube_issue.sv ctg_cube_wb_in.sv ctg_cube_read.sv ctg_cube_write_arb.sv ctg_cube.sv ctg_cube_counts_formal.sv
cover_list: read_slang --top ctg_cube_counts_formal -G CHANNEL_DEPTH=4 -G HELPERS=0 -G FILL=2 ctg_pkg.sv ctg_cube_pkg.sv ctg_onehot_pick.sv ctg_ram_1r1w_macro.sv ctg_ram_1r1w.sv ctg_fifo_sync.sv ctg_skid_buffer.sv ctg_cube_queue.sv ctg_cube_fe_in.sv ctg_cube_issue.sv ctg_cube_wb_in.sv ctg_cube_read.sv ctg_cube_write_arb.sv ctg_cube.sv ctg_cube_counts_formal.sv
prep -top ctg_cube_counts_formal

[files]
../../rtl/pkg/ctg_pkg.sv
../../rtl/cube/ctg_cube_pkg.sv
../../rtl/common/ctg_onehot_pick.sv
../../rtl/common/ctg_ram_1r1w_macro.sv
../../rtl/common/ctg_ram_1r1w.sv
../../rtl/common/ctg_fifo_sync.sv
../../rtl/common/ctg_skid_buffer.sv
../../rtl/cube/ctg_cube_queue.sv
../../rtl/cube/ctg_cube_fe_in.sv
../../rtl/cube/ctg_cube_issue.sv
../../rtl/cube/ctg_cube_wb_in.sv
../../rtl/cube/ctg_cube_read.sv
../../rtl/cube/ctg_cube_write_arb.sv
../../rtl/cube/ctg_cube.sv
ctg_cube_counts_formal.sv
