rtl/common/ctg_onehot_pick.sv
rtl/common/ctg_ram_sp.sv
rtl/common/ctg_ram_1r1w.sv
rtl/common/ctg_sync_2ff.sv
rtl/common/ctg_rst_sync.sv
rtl/common/ctg_cross_gate.sv
rtl/common/ctg_sync_toggle.sv
rtl/common/ctg_fifo_sync.sv
rtl/common/ctg_skid_buffer.sv
rtl/common/ctg_fifo_async.sv
rtl/common/ctg_clock_gate.sv
rtl/common/ctg_window_table.sv
