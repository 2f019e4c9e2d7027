# =============================================================================
# mutants.mk : deliberate RTL faults run against the unit tests
# =============================================================================

MUTANT_JOBS  ?= $(shell nproc)
MUTANT_OUT   ?= build/mutants
MUTANT_IDS   ?=
MUTANT_PROOFS = $(basename $(notdir $(wildcard dv/mutants/equiv/*.eqy)))

.PHONY: mutants mutants-equiv

# The committed table keeps its results, so CI runs leave it untouched
mutants:
	PYTHONDONTWRITEBYTECODE=1 python3 dv/mutants/run_mutants.py --no-update \
	  --jobs $(MUTANT_JOBS) --out $(MUTANT_OUT) $(MUTANT_IDS)

mutants-equiv:
	for id in $(MUTANT_PROOFS); do \
	  dv/mutants/equiv/prove.sh $$id $(MUTANT_OUT)/equiv || exit 1; \
	done
