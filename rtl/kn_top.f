// Shipped build: library, units and kn_top (paths relative to this file)
+incdir+.
-F lib/lib.f
// Units and kn_top are listed below this line
