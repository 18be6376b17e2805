# M19 equivalence, delay gate reject counter

# Both designs start from their own reset state, so each side sets the init
# values of the two registers that are left unmatched. The counter is reset
# only together with the seed flag, and a seeded gate clears the counter
# before it is read, which PDR proves over the unmatched pair.
[gold]
read_verilog -sv ../base/rtl/mto_exch_gate.v
prep -top mto_exch_gate
setattr -set init 1'b1 w:dly_seed_reg
setattr -set init 8'b00000000 w:dly_count_reg

[gate]
read_verilog -sv rtl/mto_exch_gate.v
prep -top mto_exch_gate
setattr -set init 1'b1 w:dly_seed_reg
setattr -set init 8'b00000001 w:dly_count_reg

[match mto_exch_gate]
gold-nomatch dly_seed_reg
gate-nomatch dly_seed_reg
gold-nomatch dly_count_reg
gate-nomatch dly_count_reg
gold-nomatch dly_count_inc
gate-nomatch dly_count_inc
gold-nomatch dly_count_next
gate-nomatch dly_count_next
gold-nomatch dly_seed_next
gate-nomatch dly_seed_next

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
