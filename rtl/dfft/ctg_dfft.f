rtl/dfft/ctg_dfft_pkg.sv
rtl/dfft/ctg_dfft_fetch.sv
rtl/dfft/ctg_dfft_ring.sv
rtl/dfft/ctg_dfft_feed.sv
rtl/dfft/ctg_dfft_scale.sv
rtl/dfft/ctg_dfft_queue.sv
rtl/dfft/ctg_dfft_writeback.sv
rtl/dfft/ctg_dfft_nci.sv
rtl/dfft/ctg_dfft.sv
