+define+HN_ENTERPRISE
+define+HN_NUM_IOQ=64
-F gate.f
