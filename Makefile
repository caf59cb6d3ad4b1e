# Borax-CP build targets

PYTHON ?= python3
BUILD ?= build
MODELS := $(wildcard model/*.m)
BX_COVERAGE ?= 1

# Scale the parallel checks by the cores, leaving two to the checks that run beside the tests in make ci
# The mutants run after the tests, beside the coverage merge only, so they take all but two cores as well.
CORES := $(shell nproc)
TEST_JOBS ?= $(shell echo $$(( $(CORES) > 3 ? $(CORES) - 2 : 1 )))
MUTANT_JOBS ?= $(shell echo $$(( $(CORES) > 3 ? $(CORES) - 2 : 1 )))
FORMAL_JOBS ?= $(shell echo $$(( $(CORES) > 3 ? 3 : 1 )))
CI_STEPS := lint test elab mutants formal coverage

# Start the longest tests first, so no worker picks one up near the end
TEST_LONGEST := dv/tests/top/test_top24.py dv/tests/top/test_top_ranges.py dv/tests/top/test_top_random.py \
                dv/tests/hist dv/tests/top/test_top_hist.py dv/tests/top/test_top_reset.py \
                dv/tests/top/test_top_calib.py dv/tests/top/test_top_window.py dv/tests/top/test_top_lmode.py \
                dv/tests/top/test_top_control.py dv/tests/common dv/tests/top/test_top_link.py \
                dv/tests/top/test_top_merge.py dv/tests/top/test_top_timebase.py dv/tests/top/test_top_steps.py \
                dv/tests/top/test_top_stepsrandom.py dv/tests/top/test_top_lor.py \
                dv/tests/top/test_top_stats.py dv/tests/top/test_top_reorder.py
TEST_ORDER := $(TEST_LONGEST) $(filter-out dv/tests/top $(TEST_LONGEST),$(sort $(wildcard dv/tests/*)))

.PHONY: ci lint test elab model mutants formal coverage $(addprefix ci-,$(CI_STEPS))

# Run lint, elaboration and the proofs beside the tests, and the mutants and coverage after them
ci:
	@$(MAKE) --no-print-directory -k -j4 $(addprefix ci-,$(CI_STEPS))

ci-mutants ci-coverage: ci-test

# Time each step, keeping its exit status
$(addprefix ci-,$(CI_STEPS)): ci-%:
	@echo "ci: $* started"; start=$$(date +%s); status=0; \
	$(MAKE) --no-print-directory $* || status=$$?; \
	echo "ci: $* $$( [ $$status -eq 0 ] && echo passed || echo FAILED ) in $$(( $$(date +%s) - start )) s"; \
	exit $$status

lint:
	bash syn/lint.sh

test:
	BX_BUILD=$(abspath $(BUILD)) BX_COVERAGE=$(BX_COVERAGE) $(PYTHON) -m pytest $(TEST_ORDER) -q -p no:cacheprovider \
	  -n $(TEST_JOBS) --dist loadscope --no-loadscope-reorder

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
	$(PYTHON) dv/mutants/run.py --build $(abspath $(BUILD))/mutants --timeout 1500 --jobs $(MUTANT_JOBS)

# Merge the coverage of the last test run made with BX_COVERAGE=1
coverage:
	$(PYTHON) dv/coverage.py --build $(abspath $(BUILD)) --out $(abspath $(BUILD))/coverage

# Run every SymbiYosys task under formal/
formal:
	FORMAL_JOBS=$(FORMAL_JOBS) bash formal/run.sh $(abspath $(BUILD))/formal

# Run the proofs too long for make ci
formal-long:
	cd formal/hist/long && sby -f -d $(abspath $(BUILD))/formal/hist_long_merge_shallow hist_long.sby merge_shallow
	cd formal/merge/long && sby -f -d $(abspath $(BUILD))/formal/merge_long_flush_deep merge_long.sby flush_deep

.PHONY: synth pnr gates top-timing soak soak-singles soak-coincidences randoms formal-long lmode-long random-long

# Synthesize the 24-link build and time it at the slow corner
synth:
	WORK_HOME=$(abspath $(BUILD))/syn bash syn/synth.sh bx_top DEFAULT

# Lay out each unit, and check routing, DRC and both corners
# A unit past 40,000 cells at the default build is laid out smaller. bx_ctrl, bx_stats and bx_merge shrink with the
# link count and take the 4-link build. bx_coinc and bx_delay follow the window and delay depths and take the shallow
# build. bx_hist follows its cache sizes and takes the shallow build too.
PNR_UNITS ?= bx_link_rx:DEFAULT bx_calib:DEFAULT bx_reorder:DEFAULT bx_lor:DEFAULT bx_lmode:DEFAULT bx_ctrl:SMALL \
             bx_coinc:SHALLOW bx_delay:SHALLOW bx_stats:SMALL bx_merge:SMALL bx_hist:SHALLOW
pnr:
	@failed=""; for unit in $(PNR_UNITS); do \
	  WORK_HOME=$(abspath $(BUILD))/syn bash syn/pnr.sh $${unit%:*} $${unit#*:} || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr: FAILED$$failed"; exit 1; fi; \
	echo "pnr: every unit passes"

# Synthesize the 4-link build and run its netlist in Icarus
# The run file is not named test_*.py, so make test leaves it out.
gates:
	WORK_HOME=$(abspath $(BUILD))/syn bash syn/synth.sh bx_top SMALL
	BX_BUILD=$(abspath $(BUILD)) $(PYTHON) -m pytest dv/tests/gates/run_gates.py -q -p no:cacheprovider

# Place the 4-link build that make gates synthesizes, and time the paths between its units at both corners
top-timing:
	WORK_HOME=$(abspath $(BUILD))/syn bash syn/top_place.sh bx_top SMALL

# Run one long frame of uncorrelated singles at 24 links and score its delayed pairs
randoms:
	BX_BUILD=$(abspath $(BUILD)) BX_COVERAGE=$(BX_COVERAGE) $(PYTHON) -m pytest dv/tests/top/run_randoms.py -q -s \
	  -p no:cacheprovider

# Hold the list-mode input with the ring full for about 2^25 records, outside make test
lmode-long:
	BX_BUILD=$(abspath $(BUILD)) BX_COVERAGE=$(BX_COVERAGE) $(PYTHON) -m pytest dv/tests/lmode/run_lmode_long.py -q -s \
	  -p no:cacheprovider

# Run the 4-link random seeds that change the block between frames, outside make test
# Only six of them run in make test (CHANGE_SEEDS in dv/tests/top/test_top_random.py). This target runs the other 60
# and the four long seeds, about 25 minutes of worker time.
random-long:
	BX_BUILD=$(abspath $(BUILD)) BX_COVERAGE=$(BX_COVERAGE) $(PYTHON) -m pytest dv/tests/top/run_random_long.py -q \
	  -p no:cacheprovider -n $(TEST_JOBS)

# Run the 24-link coincidence and singles loads for over 1 ms each in one frame, outside make test
# The soak-singles and soak-coincidences targets run one of the two.
soak:
	BX_BUILD=$(abspath $(BUILD)) BX_COVERAGE=$(BX_COVERAGE) $(PYTHON) -m pytest dv/tests/top/run_soak.py -q -s \
	  -p no:cacheprovider

soak-singles soak-coincidences: soak-%:
	BX_BUILD=$(abspath $(BUILD)) BX_COVERAGE=$(BX_COVERAGE) $(PYTHON) -m pytest dv/tests/top/run_soak.py -q -s \
	  -p no:cacheprovider -k $*
