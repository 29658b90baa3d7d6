# Read after a unit bench's generated makefile, in its object folder or in the
# shared run-time library folder

# Everything that goes into the compile of the run-time library
runtime-key:
	@echo $(sort $(VK_GLOBAL_OBJS)) $(CXX) $(OPT_GLOBAL) $(CXXFLAGS) $(CPPFLAGS)

runtime-objects: $(VK_GLOBAL_OBJS)

# Files that hold nothing but the testbench's initial blocks
TB_OBJS := $(shell for file in $(filter-out %Slow.cpp,$(wildcard $(VM_PREFIX)___024root__[0-9]*.cpp)); do \
	grep '^[A-Za-z].*{$$' $$file | grep -qv '___eval_initial__' || echo $${file%.cpp}.o; done)

# The initial blocks of a bench are inlined task by task, so that they are
# most of the C++ of the register, drain and sequencer benches, and they run
# once. They are compiled like the slow files, with the slow precompiled
# header, whose flags must match. OPT_FAST is given on the command line, so
# only an override replaces it.
$(TB_OBJS): override OPT_FAST = $(OPT_SLOW)
$(TB_OBJS): VK_PCH_I_FAST = $(VK_PCH_I_SLOW)
$(TB_OBJS): $(VK_PCH_H).slow.gch
