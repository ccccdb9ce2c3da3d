# Image update unit tests, reduced and full configuration
IMAGE_SRC := rtl/imd_pkg.sv rtl/imd_fifo.sv rtl/imd_image_load.sv rtl/imd_image.sv dv/unit/image/tb_image.sv

$(eval $(call vtest,image_small,tb_image,$(IMAGE_SRC),+define+IMD_SMALL,1,+cycles=60000))
$(eval $(call vtest,image_full,tb_image,$(IMAGE_SRC),,2,+cycles=30000))
