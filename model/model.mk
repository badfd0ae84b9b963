# Link protocol model

MODEL_BUILD ?= $(or $(BUILD_DIR),build)/model
RUMUR       ?= rumur
MODEL_CC    ?= cc

# Two sizes of one model: two groups with two commands in all, and one group
# with four commands and three stops, which wraps the sequence numbers
MODEL_SIZES := pair single

$(MODEL_BUILD)/link_pair.m: model/link.m
	@mkdir -p $(@D)
	cp $< $@

$(MODEL_BUILD)/link_single.m: model/link.m
	@mkdir -p $(@D)
	sed -e 's/^  NUM_GROUPS:.*/  NUM_GROUPS:   1;/' \
	    -e 's/^  MAX_COMMANDS:.*/  MAX_COMMANDS: 4;/' \
	    -e 's/^  MAX_STOPS:.*/  MAX_STOPS:    3;/' $< > $@

$(MODEL_BUILD)/link_%.c: $(MODEL_BUILD)/link_%.m
	$(RUMUR) --deadlock-detection stuck --output $@ $<

$(MODEL_BUILD)/link_%: $(MODEL_BUILD)/link_%.c
	$(MODEL_CC) -std=c11 -O2 -mcx16 -o $@ $< -lpthread

.PHONY: model
model: $(addprefix $(MODEL_BUILD)/link_,$(MODEL_SIZES))
	@for size in $(MODEL_SIZES); do \
	  echo "model: checking link protocol, $$size size"; \
	  $(MODEL_BUILD)/link_$$size > $(MODEL_BUILD)/link_$$size.log 2>&1; \
	  status=$$?; \
	  grep -E 'cover|error|Error|failed|states,' $(MODEL_BUILD)/link_$$size.log | grep -v 'thread'; \
	  if [ $$status -ne 0 ] || ! grep -q 'No error found' $(MODEL_BUILD)/link_$$size.log; then \
	    echo "model: FAIL ($$size), see $(MODEL_BUILD)/link_$$size.log"; exit 1; \
	  fi; \
	done; \
	echo "model: PASS"
