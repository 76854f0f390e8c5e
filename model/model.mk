# ============================================================================
# model.mk : protocol model checks with rumur
# ============================================================================

MODEL_BUILD  ?= build/model
MODEL_LIMIT  ?= 300
MODEL_CFLAGS := -O2 -mcx16
MODEL_RUMUR  := --pack-state off --set-capacity 1073741824

# ============================================================================
# Runs: model file and the constants each run overrides
# ============================================================================
MODEL_RUNS := msg_plain msg_tx_requester msg_tx_older msg_mixed \
              msg_atomic msg_dma msg_atomic_dma \
              pipe_plain pipe_tx

# Words of the form --option=value go to rumur, -liveness drops the liveness
# property (deadlock detection stays), and the others set a constant. The
# pipeline runs give each core a request budget, so every run ends in a
# drained state and rumur looks for stuck states instead of self-loops.
MODEL_msg_plain        := bhn_msg  MODE=0 NUM_LINES=1 NUM_VALUES=3 POLICIES=1 TICKS=0
MODEL_msg_tx_requester := bhn_msg  MODE=1 NUM_LINES=1 NUM_VALUES=2 POLICIES=1 TICKS=0
MODEL_msg_tx_older     := bhn_msg  MODE=1 NUM_LINES=1 NUM_VALUES=2 POLICIES=2 TICKS=1 \
                          SELF_ABORT_ON=0 -liveness
MODEL_msg_mixed        := bhn_msg  MODE=2 NUM_LINES=1 NUM_VALUES=3 POLICIES=1 TICKS=0
# Far atomics and DMA together beside a live transaction (MODE=2 with both
# on) ran past MODEL_LIMIT, so they are checked beside a transaction one at a
# time and together only with two plain cores.
MODEL_msg_atomic       := bhn_msg  MODE=2 NUM_LINES=1 NUM_VALUES=2 POLICIES=1 TICKS=0 \
                          ATOMIC_ON=1
MODEL_msg_dma          := bhn_msg  MODE=2 NUM_LINES=1 NUM_VALUES=2 POLICIES=1 TICKS=0 \
                          DMA_ON=1
MODEL_msg_atomic_dma   := bhn_msg  MODE=0 NUM_LINES=1 NUM_VALUES=2 POLICIES=1 TICKS=0 \
                          ATOMIC_ON=1 DMA_ON=1
MODEL_pipe_plain       := bhn_pipe TX_ON=0 REQ_BUDGET=3 REQ_BUDGET1=1 \
                          --deadlock-detection=stuck
MODEL_pipe_tx          := bhn_pipe TX_ON=1 REQ_BUDGET=2 REQ_BUDGET1=1 \
                          --deadlock-detection=stuck

# ============================================================================
# Target
# ============================================================================
.PHONY: model
model:
	@command -v rumur >/dev/null 2>&1 || apt-get install -y rumur
	@command -v rumur >/dev/null 2>&1 || { echo "model: rumur is not installed"; exit 1; }
	@mkdir -p $(MODEL_BUILD)
	@printf '%s\n' $(foreach r,$(MODEL_RUNS),"$(r) $(MODEL_$(r))") | { \
	  status=0; \
	  while read run src cfg; do \
	    expr="-e s/^liveness/liveness/"; \
	    opts=""; \
	    consts=""; \
	    for kv in $$cfg; do \
	      case $$kv in \
	        --*) opts="$$opts $$kv" ;; \
	        -liveness) expr="$$expr -e /^liveness/,\$$d" ;; \
	        *) consts="$$consts $$kv"; \
	           expr="$$expr -e s/^\([[:space:]]*$${kv%%=*}[[:space:]]*:[[:space:]]*\)[0-9]*;/\1$${kv#*=};/" ;; \
	      esac; \
	    done; \
	    out=$(MODEL_BUILD)/$$run; \
	    sed $$expr model/$$src.m > $$out.m || exit 1; \
	    for kv in $$consts; do \
	      grep -q "^  $${kv%%=*} *: *$${kv#*=};" $$out.m || \
	        { echo "model: $$run cannot set $$kv"; exit 1; }; \
	    done; \
	    rumur $(MODEL_RUMUR) $$opts $$out.m -o $$out.c || exit 1; \
	    cc $(MODEL_CFLAGS) -o $$out $$out.c -lpthread || exit 1; \
	    start=$$(date +%s); \
	    timeout $(MODEL_LIMIT) $$out > $$out.log 2>&1; \
	    rc=$$?; \
	    secs=$$(( $$(date +%s) - start )); \
	    states=$$(grep -E '^[[:space:]]*[0-9]+ states,' $$out.log | tail -1 | awk '{print $$1}'); \
	    if [ $$rc -eq 0 ] && grep -q "No error found" $$out.log; then \
	      echo "model: $$run passed, $$states states, $$secs s, $$cfg"; \
	    elif [ $$rc -eq 124 ]; then \
	      echo "model: $$run FAILED, not finished in $(MODEL_LIMIT) s"; \
	      status=1; \
	    else \
	      echo "model: $$run FAILED with exit $$rc, trace in $$out.log"; \
	      grep -A2 "error trace for" $$out.log; \
	      status=1; \
	    fi; \
	  done; \
	  exit $$status; \
	}
