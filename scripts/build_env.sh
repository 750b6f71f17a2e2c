# verilator build settings of the testbench runners, sourced from the tree root

# compiler cache in the build folder; the mutant copies of the tree share the one of the tree, and
# OBJCACHE= turns it off
if command -v ccache > /dev/null; then
  export OBJCACHE=${OBJCACHE-ccache}
  export CCACHE_DIR=${CCACHE_DIR:-$PWD/build/ccache}
  export CCACHE_MAXSIZE=${CCACHE_MAXSIZE:-10G}
  # verilator includes its own precompiled header in every file, which ccache accepts only so
  export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
fi

# compile jobs of one build; make test shares the cores out among its runners
build_jobs=${SEA_BUILD_JOBS:-2}

# every build carries the line, branch and cover-property counters, and every run leaves its data
# file for make coverage
coverage=(--coverage-line --coverage-user dv/coverage/sea_coverage.vlt)
