// Verilator options of the core testbench
// Compile each C++ file by itself, so that the large coroutines of the tests
// build in parallel instead of in one grouped file.
--output-groups 0
// Split long functions, so that no one C++ function holds every register update
--output-split-cfuncs 2000
// Skip the gate optimizer, as the top-level testbench does. The core's
// Verilator step takes about as long either way.
-fno-gate
