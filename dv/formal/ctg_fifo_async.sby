[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 36
cover: mode cover
cover: depth 40
multiclock on

[engines]
smtbmc yices

[script]
read_slang --top ctg_fifo_async_formal ctg_sync_2ff.sv ctg_cross_gate.sv ctg_fifo_async.sv ctg_fifo_async_formal.sv
prep -top ctg_fifo_async_formal

[files]
../../rtl/common/ctg_sync_2ff.sv
../../rtl/common/ctg_cross_gate.sv
../../rtl/common/ctg_fifo_async.sv
ctg_fifo_async_formal.sv
