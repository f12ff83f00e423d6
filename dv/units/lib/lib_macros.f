// Library tests with the RAM wrappers built from macro tiles
+define+KN_MACROS
-F ../../../rtl/lib/macros/macros.f
-F lib.f
