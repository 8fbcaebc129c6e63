[tasks]
depth4
depth3
cover

[options]
depth4: mode prove
depth3: mode prove
cover: mode cover
cover: depth 12

[engines]
depth4: abc pdr
depth3: abc pdr
cover: smtbmc yices

[script]
depth4: read_slang --top ctg_fifo_sync_formal -G DEPTH=4 ctg_ram_1r1w.sv ctg_fifo_sync.sv ctg_fifo_sync_formal.sv
depth3: read_slang --top ctg_fifo_sync_formal -G DEPTH=3 ctg_ram_1r1w.sv ctg_fifo_sync.sv ctg_fifo_sync_formal.sv
cover: read_slang --top ctg_fifo_sync_formal -G DEPTH=4 ctg_ram_1r1w.sv ctg_fifo_sync.sv ctg_fifo_sync_formal.sv
prep -top ctg_fifo_sync_formal

[files]
../../rtl/common/ctg_ram_1r1w.sv
../../rtl/common/ctg_fifo_sync.sv
ctg_fifo_sync_formal.sv
