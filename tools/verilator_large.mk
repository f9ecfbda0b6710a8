# Large generated files of a Verilator build

# Read beside the C++ makefile that Verilator writes, in its build folder. The
# initial block of the top-level testbench becomes one coroutine in a file of
# 26 MB, where a test spends well under 1% of its time. With all its code at
# -O1 the build had not finished after 25 minutes with one compile job, where
# -O0 took 6, so every generated file above 8 MB is compiled with -O0. Such a
# file cannot use the precompiled header of the optimized files, so it reads
# its headers itself.
LARGE_OBJECTS := $(patsubst ./%.cpp,%.o,$(shell find . -maxdepth 1 -name '*.cpp' -size +8M))
$(LARGE_OBJECTS): override OPT_FAST = -O0
$(LARGE_OBJECTS): override VK_PCH_I_FAST =
