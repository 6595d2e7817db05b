# Sinope-RX build targets

.PHONY: lint test elab mutants mutants-draw clean

lint:
	bash scripts/lint.sh

test:
	python3 scripts/run_tests.py $(TESTS)

elab:
	bash scripts/elab.sh

mutants:
	python3 scripts/mutants.py run

mutants-draw:
	@if [ -z "$(UNIT)" ] || [ -z "$(N)" ]; then \
	  echo "usage: make mutants-draw UNIT=<unit> N=<count> [TEST=<test,...>]"; exit 1; fi
	python3 scripts/mutants.py draw --unit $(UNIT) --count $(N) $(if $(TEST),--test $(TEST))

clean:
	rm -rf build
