-f rtl/lcc.f
-GMP_EN=0
-GNUM_PATHS=1
