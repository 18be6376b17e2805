rtl/mto_tod_pulse.v
rtl/mto_tod_slew.v
rtl/mto_tod.v
