rtl/fft/ctg_fft_pkg.sv
rtl/fft/ctg_fft_twiddle_pkg.sv
rtl/fft/ctg_fft_delay.sv
rtl/fft/ctg_fft_commutator.sv
rtl/fft/ctg_fft_normalize.sv
rtl/fft/ctg_fft_butterfly.sv
rtl/fft/ctg_fft_rotate.sv
rtl/fft/ctg_fft_stage.sv
rtl/fft/ctg_fft_input.sv
rtl/fft/ctg_fft_output.sv
rtl/fft/ctg_fft_core.sv
