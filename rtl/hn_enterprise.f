+define+HN_ENTERPRISE
-F hn_core.f
