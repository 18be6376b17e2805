[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D FORMAL mto_sync_fifo.v mto_ram_1r1w.v mto_rec_fifo.v fv_rec_fifo.sv --top fv_rec_fifo
prep -top fv_rec_fifo

[files]
../../rtl/mto_defs.vh
../../rtl/common/mto_sync_fifo.v
../../rtl/common/mto_ram_1r1w.v
../../rtl/common/mto_rec_fifo.v
fv_rec_fifo.sv
