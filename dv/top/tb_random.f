+define+SLR_TB_RANDOM
-F tb.f
