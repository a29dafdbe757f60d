# Rumur models of the credit protocol, run by make model outside CI

RUMUR ?= rumur
RUMUR_CC ?= cc
RUMUR_BUILD := build/model
# The credit model runs once per start state (restart, flush, late grant), each its own checker
CREDIT_RUNS := restart flush late
credit_run_restart := 0
credit_run_flush := 1
credit_run_late := 2
RUMUR_MODELS := $(CREDIT_RUNS:%=bcf_credit_%) bcf_voq_pipe bcf_restart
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

$(CREDIT_RUNS:%=$(RUMUR_BUILD)/bcf_credit_%.m): $(RUMUR_BUILD)/bcf_credit_%.m: model/bcf_credit.m
	@mkdir -p $(RUMUR_BUILD)
	sed 's/^  FIRST_RUN: .*/  FIRST_RUN: $(credit_run_$*);/; s/^  LAST_RUN: .*/  LAST_RUN: $(credit_run_$*);/' $< > $@

$(RUMUR_BUILD)/bcf_voq_pipe.m $(RUMUR_BUILD)/bcf_restart.m: $(RUMUR_BUILD)/%.m: model/%.m
	@mkdir -p $(RUMUR_BUILD)
	cp $< $@

$(RUMUR_SOURCES): $(RUMUR_BUILD)/%.c: $(RUMUR_BUILD)/%.m
	@command -v $(RUMUR) > /dev/null 2>&1 || { echo "FAIL: $(RUMUR) not found (apt package rumur)"; exit 1; }
	$(RUMUR) --quiet --output $@ $<

# Never -march=native, which gcc 12 miscompiles on some hosts
$(RUMUR_CHECKERS): $(RUMUR_BUILD)/%: $(RUMUR_BUILD)/%.c
	$(RUMUR_CC) -O2 -mcx16 -o $@ $< -lpthread
