# Extra rules for a Verilator build, read after the generated makefile.
#
# A generated file of more than 2 MB that defines coroutines holds a testbench's test
# program, every task inlined into one function that Verilator cannot split. It compiles
# at OPT_LARGE instead of OPT_FAST, and without the precompiled header, because gcc
# refuses a header precompiled at another optimisation level.
LARGE_OBJECTS := $(patsubst ./%.cpp,%.o,$(shell find . -maxdepth 1 -name '$(VM_PREFIX)*.cpp' \
  -size +2048k -exec grep -l '^VlCoroutine' {} +))

$(LARGE_OBJECTS): private override OPT_FAST := $(OPT_LARGE)
$(LARGE_OBJECTS): private override VK_PCH_I_FAST :=
