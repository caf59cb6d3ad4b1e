# Borax-CP build targets

PYTHON ?= python3
BUILD ?= build
MODELS := $(wildcard model/*.m)
BX_COVERAGE ?= 1

.PHONY: ci lint test elab model mutants formal coverage

ci: lint test elab mutants formal coverage

lint:
	bash syn/lint.sh

test:
	BX_BUILD=$(abspath $(BUILD)) BX_COVERAGE=$(BX_COVERAGE) $(PYTHON) -m pytest dv/tests -q -p no:cacheprovider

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
	$(PYTHON) dv/mutants/run.py --build $(abspath $(BUILD))/mutants --timeout 1500

# Merge the coverage of the last test run made with BX_COVERAGE=1
coverage:
	$(PYTHON) dv/coverage.py --build $(abspath $(BUILD)) --out $(abspath $(BUILD))/coverage

# Run every SymbiYosys task under formal/
formal:
	bash formal/run.sh $(abspath $(BUILD))/formal
