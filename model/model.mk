# Murphi models

MODELS := commit_protocol fault_pipeline
MODEL_BUILD := $(BUILD)/model
MODEL_TIME_LIMIT := 300
MODEL_CC := cc -O2 -mcx16

.PHONY: model

# Check every model, then fail if any of them failed
model:
	@command -v rumur > /dev/null || { echo "model: rumur is not installed (Debian package rumur)" >&2; exit 1; }
	@mkdir -p $(MODEL_BUILD)
	@status=0; \
	for name in $(MODELS); do \
	  log=$(MODEL_BUILD)/$$name.log; \
	  echo "model: $$name: generating the checker"; \
	  rumur --quiet --deadlock-detection stuttering --output $(MODEL_BUILD)/$$name.c model/$$name.m \
	    || { echo "model: $$name: FAIL, rumur rejected the model"; status=1; continue; }; \
	  echo "model: $$name: compiling"; \
	  $(MODEL_CC) -o $(MODEL_BUILD)/$$name $(MODEL_BUILD)/$$name.c -lpthread \
	    || { echo "model: $$name: FAIL, the checker does not compile"; status=1; continue; }; \
	  echo "model: $$name: checking, limit $(MODEL_TIME_LIMIT) s"; \
	  result=0; \
	  timeout $(MODEL_TIME_LIMIT) $(MODEL_BUILD)/$$name > $$log 2>&1 || result=$$?; \
	  summary=$$(grep -E '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired in [0-9]+s' $$log | sed 's/^[[:space:]]*//' || true); \
	  if [ $$result -eq 124 ]; then \
	    echo "model: $$name: FAIL, did not finish within $(MODEL_TIME_LIMIT) s"; status=1; \
	  elif [ $$result -ne 0 ] || ! grep -q 'No error found' $$log || [ -z "$$summary" ]; then \
	    reason=$$(grep -A 2 'error trace for' $$log | tail -n 1 | sed 's/^[[:space:]]*//' || true); \
	    echo "model: $$name: FAIL, $${reason:-exit status $$result}, trace in $$log"; status=1; \
	  else \
	    echo "model: $$name: pass, $$summary"; \
	  fi; \
	done; \
	exit $$status
