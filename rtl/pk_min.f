-GNOTICE_EN=0
-GSTAT_EN=0
-GROGUE_EN=0
-f rtl/pk_full.f
