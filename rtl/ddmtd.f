rtl/mto_ddmtd_sampler.v
rtl/mto_ddmtd_deglitch.v
rtl/mto_ddmtd_phase.v
rtl/mto_ddmtd_rxcnt.v
rtl/mto_ddmtd_fdet.v
rtl/mto_ddmtd_tracker.v
rtl/mto_ddmtd_merge.v
rtl/mto_ddmtd.v
