# =============================================================================
# formal.mk : SymbiYosys proof tasks and their results
# =============================================================================

FORMAL_DIR   ?= build/formal
FORMAL_TASKS ?= packer/packer.sby:prove \
                packer/packer.sby:prove_small \
                packer/packer.sby:prove_bytes \
                packer/packer.sby:bmc \
                packer/packer.sby:cover \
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
                bfw/bfw.sby:table_cover

FORMAL_ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
FORMAL_OUT   := $(abspath $(FORMAL_DIR))

.PHONY: formal

# Every task must end in PASS. A task that times out, errors or returns
# UNKNOWN fails the target like a counterexample does. Yosys's abc can hang
# with a long TMPDIR, so it is set to /tmp.
formal:
	@mkdir -p $(FORMAL_OUT)
	@failed=0; \
	for entry in $(FORMAL_TASKS); do \
	  file=$${entry%%:*}; task=$${entry##*:}; \
	  job=$$(basename $$file .sby); dir=$(FORMAL_ROOT)/$$(dirname $$file); \
	  prefix=$(FORMAL_OUT)/$$job; \
	  (cd $$dir && TMPDIR=/tmp sby -f --prefix $$prefix $$job.sby $$task) \
	    > $(FORMAL_OUT)/$${job}_$$task.log 2>&1; \
	  status=$$(cut -d' ' -f1 $${prefix}_$$task/status 2>/dev/null || echo ERROR); \
	  mode=$$(awk '$$1 == "mode" {print $$2}' $${prefix}_$$task/config.sby 2>/dev/null); \
	  depth=$$(awk '$$1 == "depth" {print $$2}' $${prefix}_$$task/config.sby 2>/dev/null); \
	  case $$mode in prove) bound=unbounded;; *) bound="depth $${depth:-20}";; esac; \
	  (cd $$dir && sby --prefix $$prefix $$job.sby $$task --statusfmt csv --latest 2>/dev/null) | \
	    awk -F, -v task=$$job:$$task -v bound="$$bound" \
	      'NR > 1 { sub(/^[^.]*\./, "", $$5); printf "%-24s %-22s %-8s %s\n", task, $$5, $$8, bound }'; \
	  printf "%-24s %-22s %-8s %s\n" $$job:$$task "(task)" $$status "$$bound"; \
	  if [ "$$status" != PASS ]; then failed=1; fi; \
	done; \
	exit $$failed
