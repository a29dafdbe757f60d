# Rumur models of the credit protocol, run by make model outside CI

RUMUR ?= rumur
RUMUR_CC ?= cc
RUMUR_BUILD := build/model
RUMUR_MODELS := bcf_credit bcf_voq_pipe
RUMUR_SOURCES := $(RUMUR_MODELS:%=$(RUMUR_BUILD)/%.c)
RUMUR_CHECKERS := $(RUMUR_MODELS:%=$(RUMUR_BUILD)/%)

.PHONY: model
model: $(RUMUR_CHECKERS)
	@for name in $(RUMUR_MODELS); do \
	  log=$(RUMUR_BUILD)/$$name.log; \
	  echo "model $$name: running"; \
	  ./$(RUMUR_BUILD)/$$name > $$log 2>&1; status=$$?; \
	  grep -q "No error found" $$log || status=1; \
	  echo "model $$name: `grep -A2 'State Space Explored' $$log | tail -n 1 | sed 's/^[[:space:]]*//'`"; \
	  if [ $$status -ne 0 ]; then \
	    tail -n 60 $$log; \
	    echo "FAIL: model $$name found an error, see $$log"; \
	    exit 1; \
	  fi; \
	done; \
	echo "PASS: models"

$(RUMUR_SOURCES): $(RUMUR_BUILD)/%.c: model/%.m
	@command -v $(RUMUR) > /dev/null 2>&1 || { echo "FAIL: $(RUMUR) not found (apt package rumur)"; exit 1; }
	@mkdir -p $(RUMUR_BUILD)
	$(RUMUR) --quiet --output $@ $<

# Never -march=native, which gcc 12 miscompiles on some hosts
$(RUMUR_CHECKERS): $(RUMUR_BUILD)/%: $(RUMUR_BUILD)/%.c
	$(RUMUR_CC) -O2 -mcx16 -o $@ $< -lpthread
