// Verilator options of every coverage build
--main
--exe
--timing
--assert
--coverage-line
--coverage-user
--coverage-per-instance
--x-assign unique
--x-initial unique
-Wno-fatal
-Wno-lint
-Wno-style
-Wno-MULTIDRIVEN
