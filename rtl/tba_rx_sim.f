-f rtl/tba_models.f
-f rtl/tba_rx.f
