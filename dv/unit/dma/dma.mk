DMA_TB_SRC := rtl/imd_pkg.sv rtl/imd_fifo.sv rtl/imd_dma.sv dv/unit/dma/tb_imd_dma.sv

$(eval $(call vtest,dma_unit,tb_imd_dma,$(DMA_TB_SRC),,1,))
$(eval $(call vtest,dma_unit_seed2,tb_imd_dma,$(DMA_TB_SRC),,2,))

# Extra seed, outside CI
LONG_TESTS += dma_unit_seed2
