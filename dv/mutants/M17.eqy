# M17 equivalence, tracker integral term

# The integral term is added only for a small residue, whose bits 47 to 45
# are equal, so bit 46 extends the sign as well as bit 47 does.
[gold]
read_verilog -sv ../base/rtl/mto_ddmtd_tracker.v
prep -top mto_ddmtd_tracker

[gate]
read_verilog -sv rtl/mto_ddmtd_tracker.v
prep -top mto_ddmtd_tracker

[match mto_ddmtd_tracker]
gold-nomatch res_beta
gate-nomatch res_beta
gold-nomatch res_small
gate-nomatch res_small

[strategy sat]
use sat
depth 5
