-f rtl/lcc.f
-GMP_EN=0
