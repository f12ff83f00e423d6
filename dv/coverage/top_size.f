// Reduced top-level size for the coverage runs of the full-size tests
+define+TB_CONTEXTS=16
+define+TB_LINES=64
+define+TB_MSHRS=8
+define+TB_PORT_IDS=16
+define+TB_WALKS=16
+define+TB_CONTIGS=256
+define+TB_EPOCHS=16
