+define+OUI_MAX_STREAMS=2
+define+OUI_BW40_EN=0
-f rtl/oui_rx.f
