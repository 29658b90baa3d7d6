# Read after a unit bench's generated makefile, in its object folder or in the
# shared run-time library folder

# Everything that goes into the compile of the run-time library
runtime-key:
	@echo $(sort $(VK_GLOBAL_OBJS)) $(CXX) $(OPT_GLOBAL) $(CXXFLAGS) $(CPPFLAGS)

runtime-objects: $(VK_GLOBAL_OBJS)
