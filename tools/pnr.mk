# =============================================================================
# pnr.mk : commands of the unit layout flow
# =============================================================================

PNR_TOOLS_DIR  := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

PNR_THREADS    ?= $(JOBS)

# Synthesis, layout, sign-off figures and equivalence of unit $*, from the
# file list, constraints, layout settings and kept modules of the calling make
PNR_CMD         = RTL_LIST=$(RTL_LIST) SDC=$(SDC) PNR_CONFIG=$(PNR_CONFIG) \
                  KEPT_MODULES="$(PNR_KEPT_$*)" \
                  $(PNR_TOOLS_DIR)/pnr.sh $* $(PNR_DIR)/$* $(PNR_THREADS)
PNR_REPORT_CMD  = python3 $(PNR_TOOLS_DIR)/pnr_report.py $(PNR_DIR) $(PNR_UNITS)
