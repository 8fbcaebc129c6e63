rtl/pkg/ctg_pkg.sv
rtl/pkg/ctg_regs_pkg.sv
rtl/adc/ctg_halfband_pkg.sv
rtl/tmg/ctg_tmg_pkg.sv
rtl/seq/ctg_seq_pkg.sv
rtl/fft/ctg_fft_pkg.sv
rtl/fft/ctg_fft_twiddle_pkg.sv
rtl/rfft/ctg_rfft_pkg.sv
rtl/common/ctg_onehot_pick.sv
rtl/common/ctg_ram_sp_macro.sv
rtl/common/ctg_ram_1r1w_macro.sv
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
rtl/tmg/ctg_tmg_dither.sv
rtl/tmg/ctg_tmg_receiver.sv
rtl/tmg/ctg_tmg_plan.sv
rtl/tmg/ctg_tmg_sequencer.sv
rtl/tmg/ctg_tmg_report.sv
rtl/tmg/ctg_tmg.sv
rtl/adc/ctg_adc_dc.sv
rtl/adc/ctg_adc_halfband.sv
rtl/adc/ctg_adc_halfband_filter.sv
rtl/adc/ctg_adc.sv
rtl/ifm/ctg_ifm_detect.sv
rtl/ifm/ctg_ifm_taper.sv
rtl/ifm/ctg_ifm_blank.sv
rtl/ifm/ctg_ifm.sv
rtl/fft/ctg_fft_butterfly.sv
rtl/fft/ctg_fft_commutator.sv
rtl/fft/ctg_fft_delay.sv
rtl/fft/ctg_fft_input.sv
rtl/fft/ctg_fft_normalize.sv
rtl/fft/ctg_fft_rotate.sv
rtl/fft/ctg_fft_stage.sv
rtl/fft/ctg_fft_output.sv
rtl/fft/ctg_fft_core.sv
rtl/rfft/ctg_rfft_buffer.sv
rtl/rfft/ctg_rfft_write.sv
rtl/common/ctg_window_table.sv
rtl/rfft/ctg_rfft_engine.sv
rtl/rfft/ctg_rfft_queue.sv
rtl/rfft/ctg_rfft_reorder.sv
rtl/rfft/ctg_rfft_convert.sv
rtl/rfft/ctg_rfft_transpose.sv
rtl/rfft/ctg_rfft.sv
rtl/bfp/ctg_bfp_encoder.sv
rtl/bfp/ctg_bfp_decoder.sv
rtl/bfp/ctg_bfp.sv
rtl/out/ctg_out_packer.sv
rtl/out/ctg_out_sender.sv
rtl/out/ctg_out.sv
rtl/seq/ctg_seq_axil.sv
rtl/seq/ctg_seq_regmap.sv
rtl/seq/ctg_seq_shadow.sv
rtl/seq/ctg_seq_commit.sv
rtl/seq/ctg_seq_abort.sv
rtl/seq/ctg_seq_events.sv
rtl/seq/ctg_seq_frames.sv
rtl/seq/ctg_seq_table.sv
rtl/seq/ctg_seq_cube.sv
rtl/seq/ctg_seq_backend.sv
rtl/seq/ctg_seq.sv
rtl/top/ctg_rsp_front.sv
rtl/top/ctg_rsp_head.sv
