rtl/sva/ctg_handshake_checker.sv
rtl/sva/ctg_fifo_sync_checker.sv
rtl/sva/ctg_skid_buffer_checker.sv
rtl/sva/ctg_skid_buffer_bind.sv
rtl/sva/ctg_fifo_async_checker.sv
rtl/sva/ctg_ram_sp_checker.sv
rtl/sva/ctg_ram_1r1w_checker.sv
rtl/sva/ctg_common_bind.sv
rtl/sva/ctg_window_table_checker.sv
rtl/sva/ctg_window_table_bind.sv
rtl/sva/ctg_sync_toggle_checker.sv
rtl/sva/ctg_sync_toggle_bind.sv
rtl/sva/ctg_tmg_checker.sv
rtl/sva/ctg_adc_checker.sv
rtl/sva/ctg_ifm_checker.sv
rtl/sva/ctg_fft_normalize_checker.sv
rtl/sva/ctg_fft_core_checker.sv
rtl/sva/ctg_rfft_checker.sv
rtl/sva/ctg_bfp_checker.sv
rtl/sva/ctg_out_checker.sv
rtl/sva/ctg_seq_checker.sv
