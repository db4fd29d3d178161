rtl/dma/sfec_dma_arbiter.sv
rtl/dma/sfec_dma_read.sv
rtl/dma/sfec_dma_write.sv
rtl/dma/sfec_dma.sv
rtl/dma/sfec_dma_chk.sv
