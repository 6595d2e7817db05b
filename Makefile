# Sinope-RX build targets

.PHONY: lint test test-long elab mutants mutants-draw sweep targets clean

lint:
	bash scripts/lint.sh

# COVERAGE=1 collects line, branch and cover-point data for make coverage
COVERAGE ?= 0
TEST_FLAGS = $(if $(filter-out 0,$(COVERAGE)),--coverage) $(if $(JOBS),--jobs $(JOBS) --cores $(JOBS))

test:
	python3 scripts/run_tests.py $(TEST_FLAGS) $(TESTS)

# Tests registered as long, outside CI, run before a change of the RTL lands
test-long:
	python3 scripts/run_tests.py --long $(if $(JOBS),--jobs $(JOBS) --cores $(JOBS)) $(TESTS)

elab:
	bash scripts/elab.sh

# Merge and check the data of the last make test COVERAGE=1
.PHONY: coverage
coverage:
	python3 scripts/coverage.py

.PHONY: formal
formal:
	python3 dv/formal/run_formal.py $(if $(FORMAL_JOBS),--jobs $(FORMAL_JOBS))

# MUTANT_CORES=<n> leaves the other cores to a run beside the mutants
mutants:
	python3 scripts/mutants.py run $(if $(MUTANT_CORES),--cores $(MUTANT_CORES)) $(ROWS)

# Cell-search target on the bit-exact model, 200 fixed-seed trials. TARGET_FLAGS
# (--first-seed, --profile, --boundary) selects other trials for a characterization.
targets:
	python3 scripts/targets.py --trials $(or $(TRIALS),200) --jobs $(or $(JOBS),2) $(TARGET_FLAGS)

sweep:
	python3 dv/tb/top/sweep.py --seeds $(or $(SEEDS),100-199) --jobs $(or $(JOBS),4)

mutants-draw:
	@if [ -z "$(UNIT)" ] || [ -z "$(N)" ]; then \
	  echo "usage: make mutants-draw UNIT=<unit> N=<count> [TEST=<test,...>]"; exit 1; fi
	python3 scripts/mutants.py draw --unit $(UNIT) --count $(N) $(if $(TEST),--test $(TEST))

.PHONY: mutants-equiv
mutants-equiv:
	bash dv/formal/equiv/run.sh

clean:
	rm -rf build

# Synthesis and layout
DESIGN ?= snp_top
SYN_UNIT = $(DESIGN:snp_%=%)
NUM_CORES ?= 4
SYN_WORK ?= build/syn
SYN_HOME = $(abspath $(SYN_WORK))
FLOW_ENV = TMPDIR=/tmp TERM=$(if $(filter-out dumb,$(TERM)),$(TERM),xterm)
FLOW = $(FLOW_ENV) $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk DESIGN=$(DESIGN) NUM_CORES=$(NUM_CORES)

FLOW_CHECK = @test -n "$(FLOW_HOME)" || { echo "flow: FLOW_HOME is not set"; exit 1; }

.PHONY: synth sta place place-sta pnr route-sta

synth:
	$(FLOW_CHECK)
	@mkdir -p $(SYN_HOME)/$(DESIGN)
	@echo "synth: $(DESIGN) into $(SYN_HOME)/$(DESIGN)"
	$(FLOW) WORK_HOME=$(SYN_HOME)/$(DESIGN) synth
	SYN_WORK=$(SYN_HOME) bash syn/sta.sh $(DESIGN) synth

sta:
	$(FLOW_CHECK)
	SYN_WORK=$(SYN_HOME) bash syn/sta.sh $(DESIGN) synth

# Place and repair timing in the layout folder, so make pnr carries on from it
place:
	$(FLOW_CHECK)
	@mkdir -p $(SYN_HOME)/pnr_$(SYN_UNIT)
	@echo "place: $(DESIGN) into $(SYN_HOME)/pnr_$(SYN_UNIT)"
	$(FLOW) WORK_HOME=$(SYN_HOME)/pnr_$(SYN_UNIT) place_repair_timing
	SYN_WORK=$(SYN_HOME) NUM_CORES=$(NUM_CORES) bash syn/sta.sh $(DESIGN) place

place-sta:
	$(FLOW_CHECK)
	SYN_WORK=$(SYN_HOME) NUM_CORES=$(NUM_CORES) bash syn/sta.sh $(DESIGN) place

pnr:
	$(FLOW_CHECK)
	@mkdir -p $(SYN_HOME)/pnr_$(SYN_UNIT)
	@echo "pnr: $(DESIGN) into $(SYN_HOME)/pnr_$(SYN_UNIT)"
	$(FLOW) WORK_HOME=$(SYN_HOME)/pnr_$(SYN_UNIT) finish
	SYN_WORK=$(SYN_HOME) NUM_CORES=$(NUM_CORES) bash syn/sta.sh $(DESIGN) route

route-sta:
	$(FLOW_CHECK)
	SYN_WORK=$(SYN_HOME) NUM_CORES=$(NUM_CORES) bash syn/sta.sh $(DESIGN) route

# Power at the typical corner, with activity from the top-level testbench.
# NETLIST measures a netlist outside SYN_WORK, and NETLIST_COMMIT names its RTL.
# DESIGN=<unit> measures a unit netlist with the activity of its instance.
SCHEDULE ?= full

.PHONY: power
power:
	$(FLOW_CHECK)
	DESIGN=$(DESIGN) SYN_WORK=$(SYN_HOME) $(if $(NETLIST),NETLIST=$(abspath $(NETLIST))) \
	  $(if $(NETLIST_COMMIT),NETLIST_COMMIT=$(NETLIST_COMMIT)) bash syn/power.sh $(SCHEDULE)

# Gate-level simulation of a synthesized netlist in Icarus. NETLIST takes a
# netlist outside SYN_WORK, GL_CYCLES limits the cycles simulated, and
# GL_SOURCE=rtl runs the same bench on the RTL.
GL_TEST ?= top_registers
GL_PORTS = build/gl/record/$(GL_TEST).ports
GL_ENV = SYN_WORK=$(SYN_HOME) $(if $(NETLIST),NETLIST=$(abspath $(NETLIST))) \
	$(if $(NETLIST_COMMIT),NETLIST_COMMIT=$(NETLIST_COMMIT))

.PHONY: gl-reset gl-replay
gl-reset:
	$(GL_ENV) DESIGN=$(DESIGN) GL_CYCLES=$(or $(GL_CYCLES),1000) bash syn/gl_sim.sh

# Replay of one top-level RTL test on the netlist, cycle by cycle
gl-replay:
	python3 syn/gl_record.py $(GL_TEST) $(GL_PORTS)
	$(GL_ENV) DESIGN=snp_top GL_STEP=replay GL_CYCLES=$(or $(GL_CYCLES),0) \
	  GL_PLUSARGS=+ports=$(abspath $(GL_PORTS)) bash syn/gl_sim.sh
