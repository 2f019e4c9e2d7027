# =============================================================================
# coverage.mk : line, branch and cover point run under Verilator
# =============================================================================

COVERAGE_DIR ?= build/coverage

.PHONY: coverage

coverage:
	PYTHONDONTWRITEBYTECODE=1 python3 dv/coverage.py --out $(COVERAGE_DIR) --jobs $(JOBS) $(SUITES)
