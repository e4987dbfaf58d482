# PROTOCOL MODELS
# Each Murphi model of formal/murphi is built with rumur and run to the end.
# A verifier that reports an error or a deadlock, or that runs past the five
# minute limit, fails the target. The verifier is compiled without
# -march=native, which gcc 12 miscompiles on some hosts.
RUMUR        ?= rumur
MODEL_CC     ?= gcc
MODEL_DIR    := formal/murphi
MODEL_BUILD  := $(BUILD)/model
MODEL_LIMIT  ?= 300
MODELS       := qlb_fh_protocol qlb_fh_arb_pipe

.PHONY: model $(addprefix model-,$(MODELS))

model: $(addprefix model-,$(MODELS))

$(addprefix model-,$(MODELS)): model-%:
	@mkdir -p $(MODEL_BUILD)
	@log=$(MODEL_BUILD)/$*.log; \
	$(RUMUR) --quiet --deadlock-detection stuck --output $(MODEL_BUILD)/$*.c $(MODEL_DIR)/$*.m || { echo "model: $* FAILED in rumur"; exit 1; }; \
	$(MODEL_CC) -O2 -mcx16 -o $(MODEL_BUILD)/$* $(MODEL_BUILD)/$*.c -lpthread || { echo "model: $* FAILED in $(MODEL_CC)"; exit 1; }; \
	start=$$(date +%s); \
	timeout $(MODEL_LIMIT) $(MODEL_BUILD)/$* > $$log 2>&1; rc=$$?; \
	secs=$$(( $$(date +%s) - start )); \
	states=$$(grep -Eo '^[[:space:]]*[0-9]+ states' $$log | tail -1 | sed 's/^[[:space:]]*//'); \
	if [ $$rc -eq 0 ] && grep -q 'No error found' $$log; then \
	  echo "model: $* passed, $$states explored in $${secs} s"; \
	elif [ $$rc -eq 124 ]; then \
	  echo "model: $* FAILED, not finished in $(MODEL_LIMIT) s, log in $$log"; exit 1; \
	else \
	  grep -E -A2 'error trace for the error' $$log | tail -1; \
	  echo "model: $* FAILED after $${secs} s, log in $$log"; exit 1; \
	fi
