# Verilator build settings of the testbenches

# Compile each piece of the generated C++ on its own, about 6,000 statements a piece. A mutant copy
# then compiles again only the pieces that its one changed line touches.
TB_SPLIT := --output-split 6000 --output-groups 0

# Take compiled objects from ccache when it is installed. It keys each object on the compiler, its
# options and the text of the source and of every header it reads, so an object is reused only for
# identical input. The base folder makes the copies of the mutant run hit the objects of make test.
# Verilator includes a precompiled header in every compile, which ccache caches only with these
# two sloppiness settings.
ifneq ($(shell command -v ccache 2> /dev/null),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(CURDIR)/build/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_SLOPPINESS ?= pch_defines,time_macros
export CCACHE_MAXSIZE ?= 20G
export CCACHE_NOCOMPRESS ?= 1
endif

# Compile the code that runs once (constructors, coverage points, initial blocks) without
# optimization, because gcc spends minutes on its largest pieces at -O1 for no gain in run time
TB_OPT := -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
TB_OPT_NONE := -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

# Verilate a hierarchical block once, with one build job. Under -j 2, or under the job server of a
# calling make, the generated Makefile verilates and archives the block twice at once and can
# corrupt its library, so the recipes also clear MAKEFLAGS for Verilator.
TB_HIER := --hierarchical --build-jobs 1
