# Segment buffer on simulation models of the layout flow's RAM macros, so the
# macro tiling of the RAM wrappers is simulated as well
SEGBUF_MACRO_SRC := $(SEGBUF_SRC) dv/macros/fakeram_models.sv

$(eval $(call vtest,segbuf_small_macros,tb_segbuf,$(SEGBUF_MACRO_SRC),+define+IMD_SMALL +define+IMD_FAKERAM,1,))
$(eval $(call vtest,segbuf_full_macros,tb_segbuf,$(SEGBUF_MACRO_SRC),+define+IMD_FAKERAM,2,))

# Reduced segment buffer bench with a cycle watchdog bound in
$(eval $(call vtest,segbuf_small_watchdog,tb_segbuf,$(SEGBUF_SRC) dv/unit/common/unit_watchdog.sv dv/unit/segbuf/segbuf_watchdog.sv,+define+IMD_SMALL,1,))
