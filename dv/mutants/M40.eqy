# M40 equivalence, lane 4 flag of the new CRC

# The lane 4 flag is read by the CRC only with the first-word flag, which
# is low in the first cycle after reset, and both flags are loaded in every
# cycle after it. Both sides are flattened, so the CRC inputs are no
# partition boundary, and purged of internal names, which would each make a
# partition of their own.
[gold]
read_verilog -sv -I../base/rtl ../base/rtl/common/mto_crc_step.v ../base/rtl/common/mto_crc64.v ../base/rtl/mto_txts_edit.v
prep -top mto_txts_edit
flatten
opt_clean -purge
setattr -set init 1'b0 w:crc_first_reg
setattr -set init 1'b0 w:crc_lane4_reg

[gate]
read_verilog -sv -Irtl rtl/common/mto_crc_step.v rtl/common/mto_crc64.v rtl/mto_txts_edit.v
prep -top mto_txts_edit
flatten
opt_clean -purge
setattr -set init 1'b0 w:crc_first_reg
setattr -set init 1'b1 w:crc_lane4_reg

[match mto_txts_edit]
gold-nomatch crc_first_reg
gate-nomatch crc_first_reg
gold-nomatch crc_lane4_reg
gate-nomatch crc_lane4_reg

[strategy sat]
use sat
depth 5
