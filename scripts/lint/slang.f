// Lint waivers for the whole build, one reason each

// Every build lists all library modules and macro tiles, used or not.
-Wno-unused-def

// Part-select offsets such as ring*WIDTH mix an index register with an
// integer parameter, which Verilog-2005 sizes by its own rules; Verilator's
// WIDTH checks already cover truncation and extension on every operand.
-Wno-arith-op-mismatch

// Loop counters are integers compared with unsigned vectors; Verilator's
// WIDTH and signedness checks cover the same expressions.
-Wno-sign-compare

// Inputs that a unit deliberately ignores are gathered into one sink wire
// for Verilator's UNUSEDSIGNAL rule, which checks unused nets itself; slang
// would flag that sink wire in turn.
-Wno-unused-net
