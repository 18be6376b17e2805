[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 40

[engines]
smtbmc bitwuzla

[script]
# Make the mutant copy under its own module name and stop unless it differs
# from the editor in exactly the reset line
exec -expect-return 0 -- sh m43.sh
read_slang -f files.f --top fv_txts_edit_m43
prep -top fv_txts_edit_m43

[files]
../../rtl/mto_defs.vh
../../rtl/common/mto_crc_step.v
../../rtl/common/mto_crc64.v
../../rtl/mto_txts_edit.v
fv_txts_edit_m43.sv

[file m43.sh]
set -e
sed -e "s/^module mto_txts_edit (/module mto_txts_edit_m43 (/" \
    -e "s/^      edit_open_reg  <= 1'b0;\$/      edit_open_reg  <= 1'b1;/" \
    mto_txts_edit.v > mto_txts_edit_m43.v
test "$(diff mto_txts_edit.v mto_txts_edit_m43.v | grep -c '^[<>]')" = 4

[file files.f]
+incdir+.
mto_crc_step.v
mto_crc64.v
mto_txts_edit.v
mto_txts_edit_m43.v
fv_txts_edit_m43.sv
