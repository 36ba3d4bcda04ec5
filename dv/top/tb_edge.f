+define+SLR_TB_EDGE
-F tb.f
