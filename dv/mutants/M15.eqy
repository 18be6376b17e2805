# M15 equivalence, PPS and periodic compare seconds

# Both designs start from their own reset state, so each side sets the init
# values of the registers left unmatched. The reset value of the seconds
# register is seen only in the first cycle after reset, when the PPS due
# time is one second, no step is pending and the periodic output is
# disarmed, which PDR proves over the unmatched registers.
[gold]
read_verilog -sv -I../base/rtl ../base/rtl/mto_tod_pulse.v
prep -top mto_tod_pulse
setattr -set init 48'h000000000000 w:x_sec_reg
setattr -set init 1'b0 w:x_jump_reg
setattr -set init 48'h000000000001 w:pps_due_reg
setattr -set init 1'b0 w:per_en_reg
setattr -set init 1'b0 w:per_next_ok_reg

[gate]
read_verilog -sv -Irtl rtl/mto_tod_pulse.v
prep -top mto_tod_pulse
setattr -set init 48'hFFFFFFFFFFFF w:x_sec_reg
setattr -set init 1'b0 w:x_jump_reg
setattr -set init 48'h000000000001 w:pps_due_reg
setattr -set init 1'b0 w:per_en_reg
setattr -set init 1'b0 w:per_next_ok_reg

[match mto_tod_pulse]
gold-nomatch x_sec_reg
gate-nomatch x_sec_reg
gold-nomatch x_jump_reg
gate-nomatch x_jump_reg
gold-nomatch pps_due_reg
gate-nomatch pps_due_reg
gold-nomatch per_en_reg
gate-nomatch per_en_reg
gold-nomatch per_next_ok_reg
gate-nomatch per_next_ok_reg
gold-nomatch pps_diff
gate-nomatch pps_diff
gold-nomatch per_diff
gate-nomatch per_diff
gold-nomatch per_reached
gate-nomatch per_reached
gold-nomatch per_load
gate-nomatch per_load
gold-nomatch per_advance
gate-nomatch per_advance

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
