# Register block unit tests, reduced and full configuration
REGS_SRC := rtl/imd_pkg.sv rtl/imd_regs.sv dv/unit/regs/tb_regs.sv dv/unit/regs/regs_hdr.c
REGS_ARGS := -CFLAGS -I$(abspath include)

$(eval $(call vtest,regs_small,tb_regs,$(REGS_SRC),+define+IMD_SMALL $(REGS_ARGS),1,))
$(eval $(call vtest,regs_full,tb_regs,$(REGS_SRC),$(REGS_ARGS),2,))

# The header must also build as plain C99
$(BUILD)/regs_hdr_c99.o: include/imd_regs.h dv/unit/regs/regs_hdr.c | $(BUILD)
	gcc -std=c99 -Wall -Wextra -pedantic -Werror -Iinclude -c dv/unit/regs/regs_hdr.c -o $@
$(BUILD)/regs_small/Vtb_regs $(BUILD)/regs_full/Vtb_regs: $(BUILD)/regs_hdr_c99.o include/imd_regs.h
