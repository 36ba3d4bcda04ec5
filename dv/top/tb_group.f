+define+SLR_TB_GROUP
-F tb.f
