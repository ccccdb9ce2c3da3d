# Register block unit tests, reduced and full configuration
REGS_SRC := rtl/imd_pkg.sv rtl/imd_ram_1r1w.sv rtl/imd_counter_bank.sv rtl/imd_counters.sv rtl/imd_regs.sv dv/unit/regs/tb_regs.sv dv/unit/regs/regs_hdr.c
REGS_ARGS := -CFLAGS -I$(abspath include)

$(eval $(call vtest,regs_small,tb_regs,$(REGS_SRC),+define+IMD_SMALL $(REGS_ARGS),1,))
$(eval $(call vtest,regs_full,tb_regs,$(REGS_SRC),$(REGS_ARGS),2,))

# The header must also build as plain C99
$(BUILD)/regs_hdr_c99.o: include/imd_regs.h dv/unit/regs/regs_hdr.c | $(BUILD)
	gcc -std=c99 -Wall -Wextra -pedantic -Werror -Iinclude -c dv/unit/regs/regs_hdr.c -o $@
$(BUILD)/regs_small/Vtb_regs $(BUILD)/regs_full/Vtb_regs: $(BUILD)/regs_hdr_c99.o include/imd_regs.h

# The header against the register tables of the specification
$(BUILD)/regs_spec_bin/regs_spec: dv/unit/regs/regs_spec.c include/imd_regs.h doc/interface.rst | $(BUILD)
	@mkdir -p $(BUILD)/regs_spec_bin
	gcc -std=c99 -Wall -Wextra -pedantic -Werror -O1 -Iinclude dv/unit/regs/regs_spec.c -o $@
$(eval $(call vrun,regs_spec,regs_spec_bin,regs_spec,60,1,$(abspath doc/interface.rst)))
