# The testbench's inlined test tasks are compiled without optimization. The precompiled header is
# optimized, so that file reads the header itself (the -iquote only takes up the name that follows).
COV_LARGE := $(patsubst %.cpp,%.o,$(shell find . -maxdepth 1 -name 'V*.cpp' -size +10M -printf '%f\n'))
$(COV_LARGE): private override OPT_FAST = -O0
$(COV_LARGE): private override CFG_CXXFLAGS_PCH_I = -include $(VM_PREFIX)__pch.h -iquote
