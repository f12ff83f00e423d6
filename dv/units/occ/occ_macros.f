// Occurrence unit test with the RAM wrappers built from macro tiles
+define+KN_MACROS
-F ../../../rtl/lib/macros/macros.f
-F occ.f
