# Line, branch and cover-point coverage in Verilator over the regression list

COV_LIST ?= dv/tests/cases/regress.txt
COV_KNOWN ?= dv/tests/cases/known_issues.txt
COV_EXCLUSIONS ?= dv/coverage/exclusions.txt
COV_BUILD ?= $(or $(BUILD),build)/coverage
COV_JOBS ?= $(JOBS)
COV_MIN ?= 90
VERILATOR ?= verilator
VERILATOR_COVERAGE ?= verilator_coverage

export VERILATOR VERILATOR_COVERAGE

COV_REPORT = python3 dv/coverage/cov_report.py --data $(COV_BUILD)/merged.dat \
  --compiled $(COV_BUILD)/compiled.txt --cases $(COV_BUILD)/cases.txt --exclusions $(COV_EXCLUSIONS) \
  --min $(COV_MIN) --details $(COV_BUILD)/uncovered.txt

.PHONY: coverage coverage-report

# Read the data of the last make test, or run the Verilator leg when it is stale
# Report even when a case failed, then fail on either
coverage:
	@echo "== coverage: $(COV_LIST)"
	@start=$$(date +%s); \
	python3 dv/coverage/run_coverage.py --list $(COV_LIST) --known $(COV_KNOWN) --build $(COV_BUILD) \
	  --test-build $(BUILD)/test --jobs $(COV_JOBS); run_status=$$?; \
	echo "== coverage report: $(COV_BUILD)/merged.dat"; \
	$(COV_REPORT); report_status=$$?; \
	echo "== coverage: done in $$(( $$(date +%s) - start )) s"; \
	test $$run_status -eq 0 -a $$report_status -eq 0

coverage-report:
	@echo "== coverage report: $(COV_BUILD)/merged.dat"
	$(COV_REPORT)
