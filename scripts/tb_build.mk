# The test sequences of the testbench form one very large coroutine in the first root file. It is
# compiled without optimisation, which keeps the testbench build near one minute. The precompiled
# header is built with the other flags, so this file includes the plain header instead.
$(VM_PREFIX)___024root__0.o: OPT_FAST := -O0
$(VM_PREFIX)___024root__0.o: VK_PCH_I_FAST := -include $(VM_PREFIX)__pch.h
