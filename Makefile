# nd_fabric_debug build and verification targets

BUILD ?= build
TOP := nd_fabric_debug
FLIST := rtl/$(TOP).f
SMALL := -GNUM_PORTS=2 -GNUM_OUTSTANDING=4
export TMPDIR ?= /tmp

.PHONY: all lint test coverage elab model formal synth pnr clean

all: lint elab test

# Verilator -Wall and slang on the full-size and the proof-size build
lint:
	verilator --lint-only -Wall --top-module $(TOP) -f $(FLIST)
	verilator --lint-only -Wall --top-module $(TOP) -f $(FLIST) $(SMALL)
	slang --top $(TOP) -f $(FLIST) -Wextra -Werror
	slang --top $(TOP) -f $(FLIST) -Wextra -Werror $(SMALL)

test:
	python3 dv/run_tests.py --build $(BUILD)/test

# line and branch coverage of rtl/ over the whole suite, plus the checkers' cover points
coverage:
	python3 dv/run_tests.py --coverage --build $(BUILD)/coverage && python3 dv/coverage.py $(BUILD)/coverage

elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys

# deliberate one-line faults in copies of rtl/, for units whose own tests pass
mutants:
	python3 dv/mutants/run.py --units dv/mutants/ci_units.txt --build $(BUILD)/mutants --jobs 6

model:
	bash dv/murphi/run.sh $(BUILD)/murphi

formal:
	bash dv/formal/run.sh $(BUILD)/formal

# whole block at full size, or one unit alone with UNIT=port_slice, funnel, sink, regs or stop
synth:
	bash syn/run_synth.sh $(BUILD)/synth $(or $(UNIT),top)

# layout of each unit at reduced size, not run in CI
PNR_UNITS ?= sink funnel regs stop port_slice
pnr:
	bash syn/run_pnr.sh $(BUILD)/pnr $(or $(UNIT),$(PNR_UNITS))

clean:
	rm -rf $(BUILD)
