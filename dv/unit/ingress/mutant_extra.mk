# Reduced ingress bench with a cycle watchdog bound in
$(eval $(call vtest,ingress_small_watchdog,tb_ingress,$(INGRESS_SRC) dv/unit/common/unit_watchdog.sv dv/unit/ingress/ingress_watchdog.sv,+define+IMD_SMALL,1,))
