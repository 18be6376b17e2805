[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 80
multiclock on

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang mto_sync_bit.v mto_sync_word.v fv_sync_word.sv --top fv_sync_word
prep -top fv_sync_word

[files]
../../rtl/common/mto_sync_bit.v
../../rtl/common/mto_sync_word.v
fv_sync_word.sv
