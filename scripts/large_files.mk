# Added to every testbench build after Verilator's own makefile

# Large generated files built like the slow ones
LARGE_FILE_BYTES ?= 8000000
LARGE_OBJECTS := $(patsubst %.cpp,%.o,$(shell find . -maxdepth 1 -name '*.cpp' -size +$(LARGE_FILE_BYTES)c -printf '%f\n'))

# The optimization level and the precompiled header must change together, or
# gcc refuses the header. Private, so that the headers keep their own flags.
$(LARGE_OBJECTS): $(VK_PCH_H).slow.gch
$(LARGE_OBJECTS): private override OPT_FAST = $(OPT_SLOW)
$(LARGE_OBJECTS): private override VK_PCH_I_FAST = $(VK_PCH_I_SLOW)
