rtl/mto_exch.v
