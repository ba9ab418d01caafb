# Each test of the testbench is forked into a coroutine of its own, and Verilator writes these across
# many root files. They are compiled like the slow code, without optimisation and with its precompiled
# header, which keeps them quick to build. The variables are private so that the fast precompiled
# header, a prerequisite of these objects, keeps its own flags.
TEST_OBJS := $(patsubst %.cpp,%.o,$(shell grep -l '^VlCoroutine $(VM_PREFIX)___024root___eval_initial__' \
  $(VM_PREFIX)___024root__[0-9]*.cpp 2> /dev/null | grep -v Slow))

$(TEST_OBJS): private OPT_FAST := $(OPT_SLOW)
$(TEST_OBJS): private VK_PCH_I_FAST := $(VK_PCH_I_SLOW)
$(TEST_OBJS): $(VK_PCH_H).slow.gch
