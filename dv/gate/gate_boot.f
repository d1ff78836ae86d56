-F gate.f
