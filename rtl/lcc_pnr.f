-f rtl/lcc.f
-GNUM_CONN=1024
-GNUM_PATHS=8
-GNUM_REQ=1024
