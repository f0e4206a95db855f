-GTABLES=1
-f rtl/ukv.f
-f rtl/ukv_models.f
-f rtl/ukv_chk.f
