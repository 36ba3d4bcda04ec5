+define+SLR_TB_STALL
-F tb.f
