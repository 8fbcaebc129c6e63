rtl/rfft/ctg_rfft_pkg.sv
rtl/rfft/ctg_rfft_write.sv
rtl/rfft/ctg_rfft_buffer.sv
rtl/rfft/ctg_rfft_engine.sv
rtl/rfft/ctg_rfft_convert.sv
rtl/rfft/ctg_rfft_queue.sv
rtl/rfft/ctg_rfft_reorder.sv
rtl/rfft/ctg_rfft_transpose.sv
rtl/rfft/ctg_rfft.sv
