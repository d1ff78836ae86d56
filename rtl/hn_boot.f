-F hn_core.f
