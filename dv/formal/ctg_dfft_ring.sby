[tasks]
slots1
slots3
slots12
cover

[options]
slots1: mode prove
slots1: depth 3
slots3: mode prove
slots3: depth 3
slots12: mode prove
slots12: depth 3
cover: mode cover
cover: depth 74

[engines]
slots1: smtbmc bitwuzla
slots3: smtbmc bitwuzla
slots12: smtbmc bitwuzla
cover: smtbmc yices

[script]
slots1: read_slang --top ctg_dfft_ring_formal -G RUN_SLOTS=1 ctg_pkg.sv ctg_fft_pkg.sv ctg_dfft_pkg.sv ctg_dfft_fetch.sv ctg_dfft_feed.sv ctg_dfft_ring_formal.sv
slots3: read_slang --top ctg_dfft_ring_formal -G RUN_SLOTS=3 ctg_pkg.sv ctg_fft_pkg.sv ctg_dfft_pkg.sv ctg_dfft_fetch.sv ctg_dfft_feed.sv ctg_dfft_ring_formal.sv
slots12: read_slang --top ctg_dfft_ring_formal -G RUN_SLOTS=12 ctg_pkg.sv ctg_fft_pkg.sv ctg_dfft_pkg.sv ctg_dfft_fetch.sv ctg_dfft_feed.sv ctg_dfft_ring_formal.sv
cover: read_slang --top ctg_dfft_ring_formal -G LOG2_CHIRPS=5 -G RUN_SLOTS=1 ctg_pkg.sv ctg_fft_pkg.sv ctg_dfft_pkg.sv ctg_dfft_fetch.sv ctg_dfft_feed.sv ctg_dfft_ring_formal.sv
prep -top ctg_dfft_ring_formal

[files]
../../rtl/pkg/ctg_pkg.sv
../../rtl/fft/ctg_fft_pkg.sv
../../rtl/dfft/ctg_dfft_pkg.sv
../../rtl/dfft/ctg_dfft_fetch.sv
../../rtl/dfft/ctg_dfft_feed.sv
ctg_dfft_ring_formal.sv
