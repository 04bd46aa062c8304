#!/usr/bin/env bash
# Compiler wrapper for mutant builds
# Verilator puts OBJCACHE in front of every compile of a testbench. The option list ends with
# the light level, because the last -O wins over the testbench's own -CFLAGS.
exec "$@" "${MUTANT_CXX_OPT:--O0}"
