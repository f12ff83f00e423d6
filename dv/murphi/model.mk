# Murphi models of the cache miss path, outside CI (make model)
MODEL_DIR := $(ROOT)/dv/murphi
MODEL_BUILD := $(BUILD)/murphi
MODEL_CC ?= cc
MODEL_THREADS ?= 2
MODEL_TIMEOUT ?= 300

# Each run: a model, and optionally one constant set to another value
MODEL_RUNS := kn_miss kn_miss-one-id kn_bank kn_bank-one-lane kn_ocache_bank \
	kn_ocache_bank-one-hit kn_ocache_bank-mem-stalls kn_ocache_bank-other-bank
MODEL_SET_kn_miss-one-id := ID_COUNT 1
MODEL_SET_kn_bank-one-lane := CONTEXT_STRIDE 2
MODEL_SET_kn_ocache_bank-one-hit := HIT_DEPTH 1
MODEL_SET_kn_ocache_bank-mem-stalls := MEM_STALLS 1
MODEL_SET_kn_ocache_bank-other-bank := OTHER_LANES 2
MODEL_TARGETS := $(addprefix model-,$(MODEL_RUNS))

.PHONY: $(MODEL_TARGETS) model-variants

# Generate the verifier, compile it, run it under the time limit
$(MODEL_TARGETS): model-%:
	@command -v rumur > /dev/null || { echo "model $*: FAILED, rumur is not installed (apt package rumur)"; exit 1; }
	@mkdir -p $(MODEL_BUILD)
	@cd $(MODEL_BUILD) && run=$*; source=$(MODEL_DIR)/$${run%%-*}.m; \
	set -- $(MODEL_SET_$*); \
	if [ $$# -eq 2 ]; then \
	  sed "s/^  $$1: [0-9]*;/  $$1: $$2;/" $$source > $$run.m; \
	  grep -q "^  $$1: $$2;" $$run.m || { echo "model $$run: FAILED, no constant $$1"; exit 1; }; \
	else cp $$source $$run.m; fi; \
	if ! rumur --threads $(MODEL_THREADS) --output $$run.c $$run.m > $$run.gen.log 2>&1; then \
	  echo "model $$run: FAILED, no verifier ($(MODEL_BUILD)/$$run.gen.log)"; exit 1; fi; \
	if ! $(MODEL_CC) -std=c11 -O2 -mcx16 -o $$run $$run.c -lpthread > $$run.cc.log 2>&1; then \
	  echo "model $$run: FAILED, verifier does not compile ($(MODEL_BUILD)/$$run.cc.log)"; exit 1; fi; \
	start=$$(date +%s); \
	timeout $(MODEL_TIMEOUT) ./$$run > $$run.log 2>&1; code=$$?; \
	elapsed=$$(( $$(date +%s) - start )); \
	states=$$(sed -n 's/^[[:space:]]*\([0-9][0-9]*\) states, .*/\1/p' $$run.log | tail -n 1); \
	if [ $$code -eq 124 ]; then \
	  echo "model $$run: FAILED, still running after $(MODEL_TIMEOUT) s"; exit 1; \
	elif [ $$code -ne 0 ] || ! grep -q 'No error found' $$run.log || [ -z "$$states" ]; then \
	  echo "model $$run: FAILED (exit $$code), trace in $(MODEL_BUILD)/$$run.log"; exit 1; \
	else \
	  echo "model $$run: passed, $$states states in $$elapsed s"; fi

# Deliberately broken copies of the models; each must end in a counterexample
model-variants:
	@command -v rumur > /dev/null || { echo "model-variants: FAILED, rumur is not installed (apt package rumur)"; exit 1; }
	@mkdir -p $(MODEL_BUILD)/variants
	@python3 $(MODEL_DIR)/variants.py write $(MODEL_BUILD)/variants
	@cd $(MODEL_BUILD)/variants && failed=0; \
	for name in $$(python3 $(MODEL_DIR)/variants.py list . | cut -d: -f1); do \
	  if ! rumur --threads $(MODEL_THREADS) --output $$name.c $$name.m > $$name.gen.log 2>&1 || \
	     ! $(MODEL_CC) -std=c11 -O2 -mcx16 -o $$name $$name.c -lpthread > $$name.cc.log 2>&1; then \
	    echo "variant $$name: FAILED, does not build"; failed=1; continue; fi; \
	  timeout $(MODEL_TIMEOUT) ./$$name > $$name.log 2>&1; code=$$?; \
	  reason=$$(awk '/error trace for the error/ { found = 1; next } \
	    found && NF { sub(/^[ \t]+/, ""); sub(/^.*\.m:[0-9.-]*: /, ""); print; exit }' $$name.log); \
	  if [ $$code -eq 124 ]; then echo "variant $$name: FAILED, still running after $(MODEL_TIMEOUT) s"; failed=1; \
	  elif [ $$code -eq 0 ] || [ -z "$$reason" ]; then echo "variant $$name: FAILED, no counterexample"; failed=1; \
	  else echo "variant $$name: counterexample, $$reason"; fi; \
	done; exit $$failed
