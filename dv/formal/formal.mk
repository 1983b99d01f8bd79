# ============================================================================
# formal.mk : SymbiYosys proofs of unit properties
# ============================================================================

SBY            ?= sby
FORMAL_DIR     := $(BUILD_DIR)/formal
FORMAL_TIMEOUT ?= 240

# One entry per job: <sby file>:<task>. Every file also has a cover task, which
# reaches the cover statements of its wrapper to show that the proofs are not
# vacuous and that the proved bounds are met.
FORMAL_JOBS := cfx_fifo:depth2 cfx_fifo:depth4 cfx_fifo:cover \
               cfx_tracker_free_list:prove cfx_tracker_free_list:cover \
               cfx_xlookup_free:ownership cfx_xlookup_free:rate cfx_xlookup_free:cover \
               cfx_xlookup_wbuf:proof cfx_xlookup_wbuf:cover \
               cfx_uns_alloc:prove cfx_uns_alloc:cover \
               cfx_axi_arbiter:count2 cfx_axi_arbiter:count3 cfx_axi_arbiter:cover \
               cfx_timer_wheel:ownership cfx_timer_wheel:bound cfx_timer_wheel:choice \
               cfx_timer_wheel:cover \
               cfx_reclaim_map:prove cfx_reclaim_map:cover

.PHONY: formal

# A job passes only when SymbiYosys reports PASS. A failed, undecided or
# timed-out proof, or an unreached cover statement, fails the target.
formal:
	@command -v $(SBY) > /dev/null || { echo "FAIL formal: $(SBY) is not on PATH"; exit 1; }
	@mkdir -p $(FORMAL_DIR)
	@status=0; total_start=$$(date +%s); \
	printf '%-40s %-8s %s\n' job result seconds > $(FORMAL_DIR)/summary.txt; \
	for job in $(FORMAL_JOBS); do \
	  unit=$${job%%:*}; task=$${job#*:}; \
	  name=$$unit$${task:+_$$task}; \
	  rm -rf $(FORMAL_DIR)/$$name; \
	  start=$$(date +%s); \
	  ( cd dv/formal && timeout $(FORMAL_TIMEOUT) $(SBY) -f --prefix $(abspath $(FORMAL_DIR))/$$unit \
	    $$unit.sby $$task ) > $(FORMAL_DIR)/$$name.log 2>&1; \
	  code=$$?; seconds=$$(( $$(date +%s) - start )); \
	  if [ $$code -eq 0 ] && grep -q 'DONE (PASS' $(FORMAL_DIR)/$$name.log; then \
	    result=PASS; \
	  elif [ $$code -eq 124 ]; then \
	    result=TIMEOUT; status=1; \
	  else \
	    result=FAIL; status=1; \
	  fi; \
	  printf '%-40s %-8s %s\n' $$name $$result $$seconds >> $(FORMAL_DIR)/summary.txt; \
	  echo "$$result formal $$name ($$seconds s)"; \
	  if [ $$result != PASS ]; then \
	    grep -E 'failed assertion|summary: engine' $(FORMAL_DIR)/$$name.log | sed 's/^/  /'; \
	    echo "  see $(FORMAL_DIR)/$$name.log"; \
	  fi; \
	done; \
	echo "formal: $$(( $$(date +%s) - total_start )) s in all, times in $(FORMAL_DIR)/summary.txt"; \
	exit $$status
