# Link protocol models

RUMUR ?= rumur
CC ?= cc
CFLAGS ?= -O2 -mcx16
BUILD ?= $(abspath ../build/model)
TIME_LIMIT ?= 300
THREADS ?= 2
RUMUR_FLAGS ?= --deadlock-detection off --pack-state off --set-capacity 268435456

MODELS := link_msg link_pipe_small link_pipe_large link_pipe_small_down

# Large build constants for the pipeline model
LARGE_SIZE := -e 's/^  WINDOW : .*;/  WINDOW : 8;/' \
              -e 's/^  REACH : .*;/  REACH : 4;/' \
              -e 's/^  GUARD : .*;/  GUARD : 2;/'
NO_CROSSING := -e 's/^  CROSSING : .*;/  CROSSING : false;/'
LINK_UP := -e 's/^  LINK_EVENTS : .*;/  LINK_EVENTS : 0;/'
LARGE := $(LARGE_SIZE) $(NO_CROSSING)

.PHONY: all run clean
.SECONDARY:

all: run

$(BUILD):
	mkdir -p $@

$(BUILD)/link_msg.m: link_msg.m | $(BUILD)
	cp $< $@

$(BUILD)/link_pipe_small.m: link_pipe.m | $(BUILD)
	sed $(LINK_UP) $< > $@

$(BUILD)/link_pipe_large.m: link_pipe.m | $(BUILD)
	sed $(LARGE) $(LINK_UP) $< > $@

# Small build with the link going down, without crossing rollbacks
$(BUILD)/link_pipe_small_down.m: link_pipe.m | $(BUILD)
	sed $(NO_CROSSING) $< > $@

# Large build with crossing rollbacks, run on its own with a longer TIME_LIMIT
$(BUILD)/link_pipe_large_crossing.m: link_pipe.m | $(BUILD)
	sed $(LARGE_SIZE) $(LINK_UP) $< > $@

$(BUILD)/%.c: $(BUILD)/%.m
	$(RUMUR) $(RUMUR_FLAGS) --threads $(THREADS) --output $@ $<

$(BUILD)/%.bin: $(BUILD)/%.c
	$(CC) $(CFLAGS) -o $@ $< -lpthread

# Run every model, then fail if any property failed or a run timed out
run: $(patsubst %,$(BUILD)/%.bin,$(MODELS))
	@status=0; \
	for model in $(MODELS); do \
	  echo "model: running $$model"; \
	  start=$$(date +%s); \
	  timeout $(TIME_LIMIT) $(BUILD)/$$model.bin > $(BUILD)/$$model.log 2>&1; \
	  rc=$$?; \
	  end=$$(date +%s); \
	  states=$$(grep -E '^[[:space:]]+[0-9]+ states,' $(BUILD)/$$model.log | tail -n 1 | awk '{print $$1 " states"}'); \
	  if [ $$rc -eq 124 ]; then \
	    echo "model: $$model FAILED, no result within $(TIME_LIMIT) s"; status=1; \
	  elif [ $$rc -ne 0 ] || ! grep -q 'No error found' $(BUILD)/$$model.log; then \
	    echo "model: $$model FAILED ($$states)"; \
	    sed -n '/error trace for the error/,+3p' $(BUILD)/$$model.log; \
	    status=1; \
	  else \
	    echo "model: $$model passed, $$states, $$((end - start)) s"; \
	  fi; \
	done; \
	exit $$status

clean:
	rm -rf $(BUILD)
