[tasks]
nc32_s2
nc64_s1
nc32_s3
nc16_s3
nc16_s2
cover

[options]
nc32_s2: mode prove
nc32_s2: depth 1
nc64_s1: mode prove
nc64_s1: depth 1
nc32_s3: mode prove
nc32_s3: depth 1
nc16_s3: mode prove
nc16_s3: depth 1
nc16_s2: mode prove
nc16_s2: depth 1
cover: mode cover
cover: depth 21

[engines]
nc32_s2: smtbmc bitwuzla
nc64_s1: smtbmc bitwuzla
nc32_s3: smtbmc bitwuzla
nc16_s3: smtbmc bitwuzla
nc16_s2: smtbmc bitwuzla
cover: smtbmc yices

[script]
nc32_s2: read_slang --top ctg_aoa_fetch_formal -D CTG_FIFO_MODEL_BITS=32 -G LOG2_CHIRPS=5 -G RUN_SLOTS=2 ctg_pkg.sv ctg_aoa_pkg.sv ctg_fifo_sync_model.sv ctg_aoa_fetch.sv ctg_aoa_fetch_formal.sv
nc64_s1: read_slang --top ctg_aoa_fetch_formal -D CTG_FIFO_MODEL_BITS=32 -G LOG2_CHIRPS=6 -G RUN_SLOTS=1 ctg_pkg.sv ctg_aoa_pkg.sv ctg_fifo_sync_model.sv ctg_aoa_fetch.sv ctg_aoa_fetch_formal.sv
nc32_s3: read_slang --top ctg_aoa_fetch_formal -D CTG_FIFO_MODEL_BITS=32 -G LOG2_CHIRPS=5 -G RUN_SLOTS=3 ctg_pkg.sv ctg_aoa_pkg.sv ctg_fifo_sync_model.sv ctg_aoa_fetch.sv ctg_aoa_fetch_formal.sv
nc16_s3: read_slang --top ctg_aoa_fetch_formal -D CTG_FIFO_MODEL_BITS=32 -G LOG2_CHIRPS=4 -G RUN_SLOTS=3 ctg_pkg.sv ctg_aoa_pkg.sv ctg_fifo_sync_model.sv ctg_aoa_fetch.sv ctg_aoa_fetch_formal.sv
nc16_s2: read_slang --top ctg_aoa_fetch_formal -D CTG_FIFO_MODEL_BITS=32 -G LOG2_CHIRPS=4 -G RUN_SLOTS=2 ctg_pkg.sv ctg_aoa_pkg.sv ctg_fifo_sync_model.sv ctg_aoa_fetch.sv ctg_aoa_fetch_formal.sv
cover: read_slang --top ctg_aoa_fetch_formal -D CTG_FIFO_MODEL_BITS=32 -G LOG2_CHIRPS=5 -G RUN_SLOTS=3 -G HELPERS=0 ctg_pkg.sv ctg_aoa_pkg.sv ctg_fifo_sync_model.sv ctg_aoa_fetch.sv ctg_aoa_fetch_formal.sv
prep -top ctg_aoa_fetch_formal

[files]
../../rtl/pkg/ctg_pkg.sv
../../rtl/aoa/ctg_aoa_pkg.sv
ctg_fifo_sync_model.sv
../../rtl/aoa/ctg_aoa_fetch.sv
ctg_aoa_fetch_formal.sv
