+define+HN_ENTERPRISE
-F tb.f
