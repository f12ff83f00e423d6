// Bound checkers of the shipped build (paths relative to this file)
-F chk/lib_chk.f
// Unit checkers and their bind files are listed below this line
