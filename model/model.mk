# MURPHI PROTOCOL MODELS
MODEL_DIR ?= model
MODEL_BUILD ?= build/model
MODEL_NAMES := link replay_pipe
MODEL_TIMEOUT ?= 300
MODEL_CC ?= cc
MODEL_CFLAGS ?= -O2 -mcx16

# The link model is searched to a depth of 20 rules, about 3 M states
MODEL_ARGS_link := --bound 20
MODEL_ARGS_replay_pipe :=

.PHONY: model model-rumur

model-rumur:
	@command -v rumur >/dev/null 2>&1 || apt-get install -y rumur
	@command -v rumur >/dev/null 2>&1 || { echo "rumur is not available"; exit 1; }

$(MODEL_BUILD)/%.c: $(MODEL_DIR)/%.m | model-rumur
	@mkdir -p $(MODEL_BUILD)
	rumur --colour off --deadlock-detection stuck $(MODEL_ARGS_$*) --output $@ $<

$(MODEL_BUILD)/%.bin: $(MODEL_BUILD)/%.c
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $< -lpthread

# A model passes only if it finishes in time and reports no error
model: $(addprefix $(MODEL_BUILD)/,$(addsuffix .bin,$(MODEL_NAMES)))
	@status=0; \
	for name in $(MODEL_NAMES); do \
	  log=$(MODEL_BUILD)/$$name.log; \
	  timeout $(MODEL_TIMEOUT) $(MODEL_BUILD)/$$name.bin > $$log 2>&1; \
	  rc=$$?; \
	  if [ $$rc -eq 0 ] && grep -q "No error found" $$log; then \
	    echo "model $$name: pass, $$(grep -o '[0-9]* states' $$log | tail -1)"; \
	  elif [ $$rc -eq 124 ]; then \
	    echo "model $$name: FAIL, no result within $(MODEL_TIMEOUT) s"; status=1; \
	  else \
	    echo "model $$name: FAIL, see $$log"; status=1; \
	  fi; \
	done; \
	exit $$status
