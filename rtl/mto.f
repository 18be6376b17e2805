+incdir+rtl
-f rtl/common/common.f
-f rtl/regs.f
-f rtl/tod.f
-f rtl/servo.f
-f rtl/exch.f
-f rtl/ddmtd.f
-f rtl/rxts.f
-f rtl/txts.f
rtl/mto_top.v
