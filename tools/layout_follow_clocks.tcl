# Hook before the clock tree: the virtual clocks of the port delays take the
# tree's arrival at the registers as source latency, at each later step too.
# PNR_ALIGN_VIRTUAL_CLOCKS=1 sets this when the flow starts, not on a run that
# goes on from a placed design.
align_virtual_clocks -follow
