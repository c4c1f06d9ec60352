# nd_fabric_debug build and verification targets

BUILD ?= build
TOP := nd_fabric_debug
FLIST := rtl/$(TOP).f
SMALL := -GNUM_PORTS=2 -GNUM_OUTSTANDING=4
JOBS ?= 2
export TMPDIR ?= /tmp
# Verilator's makefiles put ccache in front of the compiler when it is installed. The mutants of
# one unit share most of their generated files, so most of their objects come from the cache.
export OBJCACHE ?= $(shell command -v ccache 2>/dev/null)

.PHONY: all lint test regress coverage elab mutants model formal synth pnr gates cells clean

all: lint elab test

# Verilator -Wall and slang on the full-size and the proof-size build
lint:
	verilator --lint-only -Wall --top-module $(TOP) -f $(FLIST)
	verilator --lint-only -Wall --top-module $(TOP) -f $(FLIST) $(SMALL)
	slang --top $(TOP) -f $(FLIST) -Wextra -Werror
	slang --top $(TOP) -f $(FLIST) -Wextra -Werror $(SMALL)

# every bench is built with coverage on, so make coverage only merges this run's data
test:
	python3 dv/run_tests.py --build $(BUILD)/test --jobs $(JOBS)

# make test's lines together with those marked regress, the further seeds and the long measurement
# runs of the README (outside CI), in all units or those named in UNITS
regress:
	python3 dv/run_tests.py --regress --build $(BUILD)/regress --jobs $(JOBS) $(UNITS)

# line and branch coverage of rtl/ over the last make test run, plus the checkers' cover points
coverage:
	@if [ ! -d $(BUILD)/test/run ]; then $(MAKE) --no-print-directory test || true; fi
	python3 dv/coverage.py $(BUILD)/test --out $(BUILD)/coverage

# Conflicting drivers are checked on the flattened two-port design before any clean-up, because
# opt_clean removes a loop variable that nothing reads together with its drivers. Its warnings
# go to files only, and elab_check.py lists them from the log.
DRIVER_CHECK := read_slang -f $(FLIST) --top $(TOP) --unroll-limit=100000 $(SMALL); \
  hierarchy -check -top $(TOP); proc; flatten; check

# The SDC gives the slice_flop_names inputs a short input delay, so each must still come
# straight from a flop of the port slice. The slice is read at the size its units are laid
# out. Only opt_clean runs, because opt turns a flop that always holds its reset value
# (the write bit of mon_cplr) into a constant.
SLICE_CHECK := read_slang -f $(FLIST) --top nd_port_slice --unroll-limit=100000 --keep-hierarchy \
  -GNUM_OUTSTANDING=4 -GWAHEAD_BEATS=16; hierarchy -check -top nd_port_slice; \
  write_json $(BUILD)/elab/slice_hier.json; proc; flatten; opt_clean; write_json $(BUILD)/elab/slice_flat.json

elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys
	yosys -q -l $(BUILD)/elab/drivers.log -p "$(DRIVER_CHECK)" 2>$(BUILD)/elab/drivers.err || \
	  { tail -n 20 $(BUILD)/elab/drivers.err; exit 1; }
	python3 syn/elab_check.py $(BUILD)/elab/drivers.log
	rm -f $(BUILD)/elab/slice_hier.json $(BUILD)/elab/slice_flat.json
	yosys -q -l $(BUILD)/elab/slice.log -p "$(SLICE_CHECK)" 2>$(BUILD)/elab/slice.err || \
	  { tail -n 20 $(BUILD)/elab/slice.err; exit 1; }
	python3 syn/slice_flop_check.py syn/constraint.sdc $(BUILD)/elab/slice_hier.json $(BUILD)/elab/slice_flat.json

# Deliberate one-line faults in copies of rtl/, for units whose own tests pass. Each mutant
# is built on one core, because verilating, linking and the test run use one core anyway.
mutants:
	python3 dv/mutants/run.py --units dv/mutants/ci_units.txt --build $(BUILD)/mutants --jobs $(JOBS) \
	  --build-jobs 1

model:
	bash dv/murphi/run.sh $(BUILD)/murphi

# one core per proof, and a third of the cores at most because CI runs the proofs beside make test
FORMAL_JOBS = $(shell echo $$(( $(JOBS) > 5 ? $(JOBS) / 3 : 1 )))
formal:
	FORMAL_JOBS=$(FORMAL_JOBS) bash dv/formal/run.sh $(BUILD)/formal

# whole block at full size, or one unit alone with UNIT=port_slice, funnel, sink, regs or stop
synth:
	bash syn/run_synth.sh $(BUILD)/synth $(or $(UNIT),top)

# layout of each unit at reduced size, not run in CI
PNR_UNITS ?= sink funnel regs stop shell monitor event encoder port_regs
pnr:
	bash syn/run_pnr.sh $(BUILD)/pnr $(or $(UNIT),$(PNR_UNITS))

# Gate-level checks of the two-port netlist, outside CI. GATES_NETLIST can name a
# netlist of that size, and without it the stock flow synthesizes one first.
gates:
	bash dv/gates/run.sh $(BUILD)/gates

# generic cell count of one module, as the port slice's size is measured (outside CI)
CELLS_TOP ?= nd_port_slice
cells:
	mkdir -p $(BUILD)/cells
	yosys -q -l $(BUILD)/cells/$(CELLS_TOP).log -p "read_slang -f $(FLIST) --top $(CELLS_TOP) --unroll-limit=100000; \
	  synth -flatten -noabc -top $(CELLS_TOP); tee -q -o $(BUILD)/cells/$(CELLS_TOP).txt stat"
	@grep -m1 -E '^ +[0-9]+ cells$$' $(BUILD)/cells/$(CELLS_TOP).txt | sed 's/^ */$(CELLS_TOP): /'

clean:
	rm -rf $(BUILD)
