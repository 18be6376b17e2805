# M01 equivalence, servo reference sample flag

# Both designs start from their own reset state, so each side sets the init
# values of the registers left unmatched. Until the first epoch after reset
# the frequency and phase sample flags are low and no update is committed,
# so the reset value of the reference flag is never used.
[gold]
read_verilog -sv -I../base/rtl ../base/rtl/mto_servo_mul.v ../base/rtl/mto_servo_add.v ../base/rtl/mto_servo.v
prep -top mto_servo
setattr -set init 1'b0 w:smp_ref_ok_reg
setattr -set init 1'b0 w:smp_fdet_new_reg
setattr -set init 1'b0 w:smp_ph_ok_reg
setattr -set init 7'b0000000 w:seq_reg

[gate]
read_verilog -sv -Irtl rtl/mto_servo_mul.v rtl/mto_servo_add.v rtl/mto_servo.v
prep -top mto_servo
setattr -set init 1'b1 w:smp_ref_ok_reg
setattr -set init 1'b0 w:smp_fdet_new_reg
setattr -set init 1'b0 w:smp_ph_ok_reg
setattr -set init 7'b0000000 w:seq_reg

[match mto_servo]
gold-nomatch smp_ref_ok_reg
gate-nomatch smp_ref_ok_reg
gold-nomatch smp_fdet_new_reg
gate-nomatch smp_fdet_new_reg
gold-nomatch smp_ph_ok_reg
gate-nomatch smp_ph_ok_reg
gold-nomatch seq_reg
gate-nomatch seq_reg
gold-nomatch commit
gate-nomatch commit
gold-nomatch fll_ready
gate-nomatch fll_ready
gold-nomatch handover
gate-nomatch handover
gold-nomatch fll_update
gate-nomatch fll_update
gold-nomatch pll_update
gate-nomatch pll_update
gold-nomatch time_update
gate-nomatch time_update
gold-nomatch align_update
gate-nomatch align_update

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
