// ============================================================================
// build_large.f : large build parameters, 64 cores
// ============================================================================
-GNUM_CORES=64
-GSETS=2048
-GWAYS=16
-GSHARER_FMT=0
-GTRACKERS=64
-GRQ_ENTRIES=64
-GEVB_ENTRIES=8
-GWBB_LINES=16
-GWOT_ENTRIES=32
-GACK_ENTRIES=16
-GEVQ_ENTRIES=4
-GDIR_BANKS=8
-GDMA_ENTRIES=4
-f rtl/bhn.f
