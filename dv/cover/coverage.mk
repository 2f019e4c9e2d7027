# =============================================================================
# coverage.mk : line, branch and cover point runs under Verilator
# =============================================================================

COVERAGE_DIR    ?= build/coverage
COVERAGE_BLOCKS ?= engine txw bfw ru

.PHONY: coverage

# Each block is measured over its own suites, and every block must pass
coverage:
	@failed=0; \
	for block in $(COVERAGE_BLOCKS); do \
	  PYTHONDONTWRITEBYTECODE=1 python3 dv/coverage.py --block $$block \
	    --out $(COVERAGE_DIR)/$$block --jobs $(JOBS) $(SUITES) || failed=1; \
	done; \
	exit $$failed
