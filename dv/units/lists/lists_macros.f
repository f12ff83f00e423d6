// kn_ready_lists tests with the data RAM built from macro tiles
+define+KN_MACROS
-F ../../../rtl/lib/macros/macros.f
-F lists.f
