# read after the makefile that Verilator writes: COROUTINE_OBJS are compiled without optimization,
# with the precompiled header of the slow files, which is built with the same options
$(COROUTINE_OBJS): OPT_FAST := $(OPT_SLOW)
$(COROUTINE_OBJS): VK_PCH_I_FAST = $(VK_PCH_I_SLOW)
$(COROUTINE_OBJS): $(VK_PCH_H).slow.gch
