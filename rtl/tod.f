rtl/mto_tod.v
