[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40
multiclock on

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top ctg_sync_toggle_formal ctg_sync_2ff.sv ctg_sync_toggle.sv ctg_sync_toggle_formal.sv
prep -top ctg_sync_toggle_formal

[files]
../../rtl/common/ctg_sync_2ff.sv
../../rtl/common/ctg_sync_toggle.sv
ctg_sync_toggle_formal.sv
