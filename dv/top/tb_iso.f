+define+SLR_TB_ISO
-F tb.f
