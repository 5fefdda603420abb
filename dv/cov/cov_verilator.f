--main
--exe
--timing
--assert
--coverage-line
--coverage-user
-Wno-fatal
-Wno-lint
-Wno-style
// The testbench's helpers that are not inlined read the models' state
-Wno-IMPURE
-Wno-UNOPTFLAT
--x-assign unique
--x-initial unique
// Modules are not flattened into their parents, so their C++ is shared
-fno-inline
-fno-dfg
--output-split 20000
--output-split-cfuncs 2000
