# COVERAGE
# The figures come from the test run of make test. A failing test does not stop the report,
# because make test owns test results, but its verdict is printed with the figures.
.PHONY: coverage

coverage: $(TEST_RUN)
	$(PYTHON) dv/run_tests.py --report --build $(TEST_BUILD) > $(TEST_BUILD)/test_report.txt; \
	  echo $$? > $(TEST_BUILD)/test_status
	$(PYTHON) dv/coverage/report.py --build $(TEST_BUILD) --test-status $(TEST_BUILD)/test_status
