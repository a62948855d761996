-f rtl/lcc.f
-GTRIM_EN=0
