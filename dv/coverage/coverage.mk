# COVERAGE
# A failing test does not stop the report, because make test owns test results. The exit
# status of the run is kept and printed with the figures.
COVERAGE_BUILD ?= $(BUILD)/coverage
COVERAGE_ARGS  ?= -j $(JOBS)

.PHONY: coverage

coverage:
	mkdir -p $(COVERAGE_BUILD)
	find $(COVERAGE_BUILD) \( -name coverage.dat -o -name 'coverage_*.xml' \) -delete
	env -u RFA_COVERAGE_DIR $(PYTHON) dv/run_tests.py --coverage $(COVERAGE_ARGS) \
	  --build $(COVERAGE_BUILD); echo $$? > $(COVERAGE_BUILD)/test_status
	$(PYTHON) dv/coverage/report.py --build $(COVERAGE_BUILD) \
	  --test-status $(COVERAGE_BUILD)/test_status
