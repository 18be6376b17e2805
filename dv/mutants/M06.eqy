# M06 equivalence, tracker good count on a lost lock

# Both designs start from reset, so both sides set the init values of the
# registers left unmatched. A large residue also restarts the acquisition,
# and the count is cleared at the next residue before it can reach two, so
# PDR proves the outputs equal over the unmatched pair.
[gold]
read_verilog -sv ../base/rtl/mto_ddmtd_tracker.v
prep -top mto_ddmtd_tracker
setattr -set init 2'b00 w:good_reg
setattr -set init 1'b1 w:acq_reg

[gate]
read_verilog -sv rtl/mto_ddmtd_tracker.v
prep -top mto_ddmtd_tracker
setattr -set init 2'b00 w:good_reg
setattr -set init 1'b1 w:acq_reg

[match mto_ddmtd_tracker]
gold-nomatch good_reg
gate-nomatch good_reg
gold-nomatch good_next
gate-nomatch good_next
gold-nomatch acq_reg
gate-nomatch acq_reg
gold-nomatch acq_next
gate-nomatch acq_next

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
