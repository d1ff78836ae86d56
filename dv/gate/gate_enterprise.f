+define+HN_ENTERPRISE
-F gate.f
