# Completion unit with the ring-error flag check bound in
CPL_RING_ERR_SRC := $(CPL_TB_SRC) dv/unit/cpl/cpl_ring_err_check.sv

$(eval $(call vtest,cpl_ring_err,tb_imd_cpl,$(CPL_RING_ERR_SRC),,1,))
