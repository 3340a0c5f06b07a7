// Compile levels of every testbench build. The code that runs every cycle is compiled at -O1, which
// runs as fast as -O2 here and takes half the compile time. Constructors and initial blocks run
// once and are compiled at -O0. An -O in -CFLAGS would follow both and override them.
-MAKEFLAGS OPT_FAST=-O1
-MAKEFLAGS OPT_SLOW=-O0
