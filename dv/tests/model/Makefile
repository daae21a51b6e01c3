# Tests of the reference model

PYTEST ?= python3 -m pytest
RESULTS ?= results.xml

.PHONY: all test
all test:
	$(PYTEST) -q --junitxml=$(RESULTS) .

# Goal used when the bench runner passes a results file of its own
ifneq ($(COCOTB_RESULTS_FILE),)
$(COCOTB_RESULTS_FILE):
	$(PYTEST) -q --junitxml=$@ .
.PHONY: $(COCOTB_RESULTS_FILE)
endif
