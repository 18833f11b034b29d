# =============================================================================
# initial.mk : initial processes of a testbench built without optimization
# =============================================================================

# Read by the make run of Verilator in the object folder. The build B tests
# are module tasks that Verilator inlines into one initial process of about
# 77,000 lines, which runs once per test and took gcc six minutes at -O1.
# The precompiled header holds -O1 code, so these files go without it.
INITIAL_OBJS := $(patsubst %.cpp,%.o,$(shell grep -l '^VlCoroutine .*___eval_initial__' *.cpp))

ifneq ($(INITIAL_OBJS),)
$(INITIAL_OBJS): override OPT_FAST := -O0
$(INITIAL_OBJS): override VK_PCH_I_FAST :=
endif
