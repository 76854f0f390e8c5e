// ============================================================================
// build_small.f : small build parameters, 16 cores
// ============================================================================
-GNUM_CORES=16
-GSETS=1024
-GWAYS=8
-GSHARER_FMT=1
-GTRACKERS=24
-GRQ_ENTRIES=8
-GEVB_ENTRIES=4
-GWBB_LINES=8
-GWOT_ENTRIES=16
-GACK_ENTRIES=8
-GEVQ_ENTRIES=4
-GDIR_BANKS=4
-GDMA_ENTRIES=4
-f rtl/bhn.f
