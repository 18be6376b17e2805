rtl/mto_rxts.v
