// Verilator options of the top-level testbench
// Compile each C++ file by itself, so that the large coroutines of the tests
// build in parallel instead of in one grouped file.
--output-groups 0
// Split long functions, so that no one C++ function holds every register update
--output-split-cfuncs 2000
// Skip the gate optimizer, which took most of the Verilator step on the flat
// array. The C++ comes out about as large without it.
-fno-gate
