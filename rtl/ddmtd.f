rtl/mto_ddmtd.v
