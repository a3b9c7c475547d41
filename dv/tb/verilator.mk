# Included after the model's own makefile. Verilator inlines every task that a
# test calls into the initial block, which becomes one coroutine of some
# 400,000 lines in the top-level testbench. The C++ compiler does not finish it
# with optimization on, so the files that define a coroutine are compiled like
# the cold code, against the header rather than the optimized precompiled one.
COROUTINE_OBJS := $(patsubst %.cpp,%.o,$(shell grep -l '^VlCoroutine $(VM_PREFIX)___024root___eval_initial__' \
	$(VM_PREFIX)___024root__[0-9]*.cpp 2> /dev/null | grep -v Slow))
$(COROUTINE_OBJS): override OPT_FAST = $(OPT_SLOW)
$(COROUTINE_OBJS): override VK_PCH_I_FAST = -include $(VK_PCH_H)
