# read after the makefile that Verilator writes: LARGE_OBJS are compiled without optimization,
# with the precompiled header of the slow files, which is built with the same options
$(LARGE_OBJS): OPT_FAST := $(OPT_SLOW)
$(LARGE_OBJS): VK_PCH_I_FAST = $(VK_PCH_I_SLOW)
$(LARGE_OBJS): $(VK_PCH_H).slow.gch
