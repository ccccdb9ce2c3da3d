# Rule-memory bench, reduced configuration for CI and the full-size measurement
RM_TB := rtl/imd_pkg.sv rtl/imd_ram_sp.sv rtl/imd_bank.sv rtl/imd_xbar.sv rtl/imd_xbar_rsp.sv \
         rtl/imd_rulemem.sv dv/unit/rulemem/rm_tb_pkg.sv dv/unit/rulemem/rm_bank_mon.sv \
         dv/unit/rulemem/tb_rulemem.sv

# The crossbar's per-context run monitor is built only into this bench
RM_MON := +define+IMD_XBAR_CTX_MONITOR
FAST_BENCHES += tb_rulemem

$(eval $(call vtest,rulemem_small,tb_rulemem,$(RM_TB),+define+IMD_SMALL $(RM_MON),1,+window=8000))
$(eval $(call vtest,rulemem_full,tb_rulemem,$(RM_TB),$(RM_MON),1,+window=20000))

# Starvation schedule of the crossbar, three lanes and all lanes
$(eval $(call vtest,rulemem_starve,tb_rulemem,$(RM_TB),+define+IMD_SMALL $(RM_MON),1,+test=starve +window=4000))
$(eval $(call vtest,rulemem_starve_full,tb_rulemem,$(RM_TB),$(RM_MON),1,+test=starve +window=4000 +starve_lanes=16))
