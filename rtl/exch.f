rtl/mto_exch_sel.v
rtl/mto_exch_dreq.v
rtl/mto_exch_diff.v
rtl/mto_exch_arb.v
rtl/mto_exch_outlier.v
rtl/mto_exch_gate.v
rtl/mto_exch_chan.v
rtl/mto_exch.v
