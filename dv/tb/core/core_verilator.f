// Verilator options of the core testbench
// Compile each C++ file by itself, so that the large coroutines of the tests
// build in parallel instead of in one grouped file.
--output-groups 0
// Split long functions, so that no one C++ function holds every register update
--output-split-cfuncs 2000
