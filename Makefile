# Borax-CP build targets

PYTHON ?= python3
BUILD ?= build
MODELS := $(wildcard model/*.m)

.PHONY: ci lint test elab model mutants formal

ci: lint test elab mutants

lint:
	bash syn/lint.sh

test:
	BX_BUILD=$(abspath $(BUILD)) $(PYTHON) -m pytest dv/tests -q -p no:cacheprovider

elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl

# Check the Murphi models
model:
	@test -n "$(MODELS)" || { echo "model: no Murphi model in model/"; exit 1; }
	mkdir -p $(BUILD)/model
	set -e; for file in $(MODELS); do \
	  name=$$(basename $$file .m); \
	  echo "model: $$name"; \
	  rumur --output $(BUILD)/model/$$name.c $$file; \
	  gcc -O2 -mcx16 -o $(BUILD)/model/$$name $(BUILD)/model/$$name.c -lpthread; \
	  $(BUILD)/model/$$name; \
	done

# Run the mutants of the units whose own tests pass
mutants:
	$(PYTHON) dv/mutants/run.py --build $(abspath $(BUILD))/mutants
