# =============================================================================
# formal.mk : SymbiYosys proof tasks and their results
# =============================================================================

FORMAL_DIR   ?= build/formal
FORMAL_TASKS ?= packer/packer.sby:prove \
                packer/packer.sby:prove_small \
                packer/packer.sby:prove_bytes \
                packer/packer.sby:bmc \
                packer/packer.sby:cover \
                ru/ru.sby:unpack_bytes \
                ru/ru.sby:unpack_window \
                credit/credit.sby:prove \
                credit/credit.sby:prove_odd \
                credit/credit.sby:prove_full \
                credit/credit.sby:cover \
                txw/txw.sby:order \
                txw/txw.sby:integrity \
                txw/txw.sby:time \
                txw/txw.sby:cover \
                txw/txw.sby:intake \
                txw/txw.sby:intake_cover \
                counters/counters.sby:txw \
                counters/counters.sby:engine \
                bfw/bfw.sby:buffer \
                bfw/bfw.sby:buffer_cover \
                bfw/bfw.sby:ingress \
                bfw/bfw.sby:ingress_cover \
                bfw/bfw.sby:result \
                bfw/bfw.sby:result_cover \
                bfw/bfw.sby:table \
                bfw/bfw.sby:table_cover \
                ru/ru.sby:unpack_credits \
                ru/ru.sby:unpack_cover \
                ru/ru.sby:unpack_sections \
                ru/ru.sby:align_pops \
                ru/ru.sby:align_order \
                ru/ru.sby:align_progress \
                ru/ru.sby:align_cover \
                ru/ru.sby:port_fifo \
                ru/ru.sby:port_cover

FORMAL_ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
FORMAL_OUT   := $(abspath $(FORMAL_DIR))

.PHONY: formal

# Tasks run side by side in list order, so the long packer proofs start
# first, and their summaries are printed in list order. Every task must end
# in PASS. A task that times out, errors or returns UNKNOWN fails the target
# like a counterexample does.
FORMAL_JOBS ?= $(shell jobs=$$(( $$(nproc) / 2 )); echo $$(( jobs > 0 ? jobs : 1 )))

formal:
	@mkdir -p $(FORMAL_OUT)
	@rm -f $(FORMAL_OUT)/*.summary $(FORMAL_OUT)/*.result
	@printf '%s\n' $(FORMAL_TASKS) | \
	  xargs -P $(FORMAL_JOBS) -n 1 $(FORMAL_ROOT)/run_task.sh $(FORMAL_ROOT) $(FORMAL_OUT)
	@failed=0; \
	for entry in $(FORMAL_TASKS); do \
	  file=$${entry%%:*}; task=$${entry##*:}; job=$$(basename $$file .sby); \
	  cat $(FORMAL_OUT)/$${job}_$$task.summary 2>/dev/null || echo "$$entry: no summary"; \
	  result=$$(cat $(FORMAL_OUT)/$${job}_$$task.result 2>/dev/null); \
	  if [ "$$result" != PASS ]; then failed=1; fi; \
	done; \
	exit $$failed
