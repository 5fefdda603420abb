# Register header dump read by the register block's unit test.
REGS_HDR_DIR := build/common/regs

$(REGS_HDR_DIR)/chr_regs_hdr.svh: include/chr_regs.h dv/unit/regs/chr_regs_hdr_dump.c
	mkdir -p $(REGS_HDR_DIR)
	gcc -std=c99 -O1 -Wall -Wextra -pedantic -Werror -Iinclude \
	    dv/unit/regs/chr_regs_hdr_dump.c -o $(REGS_HDR_DIR)/chr_regs_hdr_dump
	$(REGS_HDR_DIR)/chr_regs_hdr_dump > $@

.PHONY: regs-header
regs-header: $(REGS_HDR_DIR)/chr_regs_hdr.svh
