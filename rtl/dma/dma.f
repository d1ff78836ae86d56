hn_dma_pkg.sv
hn_dma_ramq.sv
hn_dma_pace.sv
hn_dma_rd.sv
hn_dma_wr.sv
hn_dma.sv
