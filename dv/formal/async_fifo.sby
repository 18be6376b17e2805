[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 60
multiclock on

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang mto_sync_bit.v mto_async_fifo.v fv_async_fifo.sv --top fv_async_fifo
prep -top fv_async_fifo

[files]
../../rtl/common/mto_sync_bit.v
../../rtl/common/mto_async_fifo.v
fv_async_fifo.sv
