[tasks]
nc32
nc64
cover

[options]
nc32: mode bmc
nc32: depth 20
nc64: mode bmc
nc64: depth 16
cover: mode cover
cover: depth 20

[engines]
nc32: abc bmc3
nc64: abc bmc3
cover: smtbmc yices

[script]
nc32: read_slang --top ctg_aoa_fetch_formal -D CTG_FIFO_MODEL_BITS=32 -G LOG2_CHIRPS=5 -G RUN_SLOTS=3 ctg_pkg.sv ctg_aoa_pkg.sv ctg_fifo_sync_model.sv ctg_aoa_fetch.sv ctg_aoa_fetch_formal.sv
nc64: read_slang --top ctg_aoa_fetch_formal -D CTG_FIFO_MODEL_BITS=32 -G LOG2_CHIRPS=6 -G RUN_SLOTS=1 ctg_pkg.sv ctg_aoa_pkg.sv ctg_fifo_sync_model.sv ctg_aoa_fetch.sv ctg_aoa_fetch_formal.sv
cover: read_slang --top ctg_aoa_fetch_formal -D CTG_FIFO_MODEL_BITS=32 -G LOG2_CHIRPS=5 -G RUN_SLOTS=3 ctg_pkg.sv ctg_aoa_pkg.sv ctg_fifo_sync_model.sv ctg_aoa_fetch.sv ctg_aoa_fetch_formal.sv
prep -top ctg_aoa_fetch_formal

[files]
../../rtl/pkg/ctg_pkg.sv
../../rtl/aoa/ctg_aoa_pkg.sv
ctg_fifo_sync_model.sv
../../rtl/aoa/ctg_aoa_fetch.sv
ctg_aoa_fetch_formal.sv
