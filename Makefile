# Sinope-RX build targets

.PHONY: lint test elab mutants mutants-draw clean

lint:
	bash scripts/lint.sh

test:
	python3 scripts/run_tests.py $(TESTS)

elab:
	bash scripts/elab.sh

.PHONY: formal
formal:
	python3 dv/formal/run_formal.py

mutants:
	python3 scripts/mutants.py run

mutants-draw:
	@if [ -z "$(UNIT)" ] || [ -z "$(N)" ]; then \
	  echo "usage: make mutants-draw UNIT=<unit> N=<count> [TEST=<test,...>]"; exit 1; fi
	python3 scripts/mutants.py draw --unit $(UNIT) --count $(N) $(if $(TEST),--test $(TEST))

clean:
	rm -rf build

# Synthesis and layout
DESIGN ?= snp_top
NUM_CORES ?= 4
FLOW_ENV = TMPDIR=/tmp TERM=$(if $(filter-out dumb,$(TERM)),$(TERM),xterm)
FLOW = $(FLOW_ENV) $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk DESIGN=$(DESIGN) NUM_CORES=$(NUM_CORES)

FLOW_CHECK = @test -n "$(FLOW_HOME)" || { echo "flow: FLOW_HOME is not set"; exit 1; }

.PHONY: synth sta pnr

synth:
	$(FLOW_CHECK)
	@mkdir -p build/syn/$(DESIGN)
	@echo "synth: $(DESIGN) into build/syn/$(DESIGN)"
	$(FLOW) WORK_HOME=$(CURDIR)/build/syn/$(DESIGN) synth
	bash syn/sta.sh $(DESIGN)

sta:
	$(FLOW_CHECK)
	bash syn/sta.sh $(DESIGN)

pnr:
	$(FLOW_CHECK)
	@mkdir -p build/syn/pnr_$(DESIGN:snp_%=%)
	@echo "pnr: $(DESIGN) into build/syn/pnr_$(DESIGN:snp_%=%)"
	$(FLOW) WORK_HOME=$(CURDIR)/build/syn/pnr_$(DESIGN:snp_%=%) finish
