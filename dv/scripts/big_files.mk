# ============================================================================
# big_files.mk : build test sequence files at the slow files' level
# ============================================================================
# Read after Verilator's own makefile, in the folder of the build. A test
# sequence becomes one coroutine that Verilator cannot split, and gcc needs
# many minutes for it at -O1, while the sequence costs little at run time.
# These files take the level and the precompiled header of the slow files
# (-O0 unless OPT_SLOW is given). The variables are private, so that the
# header that the other files share keeps its own level, and they override
# the level given on the command line.

BIG_SIZE ?= 4M
BIG_OBJS := $(patsubst ./%.cpp,%.o,$(shell find . -maxdepth 1 -name '*.cpp' -size +$(BIG_SIZE)))

# With BIG_SEQUENCE set, every file that holds code of the initial blocks'
# coroutines, which is how a unit test sequence comes out
ifneq ($(BIG_SEQUENCE),)
BIG_OBJS += $(patsubst %.cpp,%.o,$(shell grep -l -E \
              '^(void|VlCoroutine) [A-Za-z0-9_]+___eval_initial__[A-Za-z0-9_]*Vtiming' *.cpp))
endif

# With ALL_SLOW set, every file, which is how a mutant row builds
ifneq ($(ALL_SLOW),)
BIG_OBJS += $(patsubst ./%.cpp,%.o,$(shell find . -maxdepth 1 -name '*.cpp'))
endif
BIG_OBJS := $(sort $(BIG_OBJS))

$(BIG_OBJS): $(VK_PCH_H).slow.gch
$(BIG_OBJS): override private OPT_FAST := $(OPT_SLOW)
$(BIG_OBJS): override private VK_PCH_I_FAST := $(VK_PCH_I_SLOW)
