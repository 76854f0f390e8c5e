// ============================================================================
// build_proof.f : proof build parameters, 4 cores
// ============================================================================
-GNUM_CORES=4
-GSETS=2
-GWAYS=2
-GSHARER_FMT=0
-GTRACKERS=4
-GRQ_ENTRIES=2
-GEVB_ENTRIES=2
-GWBB_LINES=2
-GWOT_ENTRIES=2
-GACK_ENTRIES=2
-GEVQ_ENTRIES=2
-GDIR_BANKS=1
-GDMA_ENTRIES=2
-f rtl/bhn.f
