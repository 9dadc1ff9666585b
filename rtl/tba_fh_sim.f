-f rtl/tba_models.f
-f rtl/tba_fh.f
