# ============================================================================
# big_files.mk : build the largest generated C++ files at a low level
# ============================================================================
# Read after Verilator's own makefile, in the folder of the build. A test
# sequence becomes one coroutine that Verilator cannot split, and gcc needs
# many minutes for it at -O1, while the sequence costs little at run time.
# These files take the plain header, because gcc refuses a precompiled header
# built at another level. The variables are private, so that the precompiled
# header that the other files share keeps its own level, and they override
# the level given on the command line.

BIG_SIZE ?= 4M
BIG_OPT  ?= -O0
BIG_OBJS := $(patsubst ./%.cpp,%.o,$(shell find . -maxdepth 1 -name '*.cpp' -size +$(BIG_SIZE)))

$(BIG_OBJS): override private OPT_FAST := $(BIG_OPT)
$(BIG_OBJS): override private VK_PCH_I_FAST := $(CFG_CXXFLAGS_PCH_I) $(VK_PCH_H)
