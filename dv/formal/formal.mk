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

# Jobs that take longest start first
FORMAL_SLOW := cfx_timer_wheel:choice cfx_tracker_free_list:prove cfx_timer_wheel:bound \
               cfx_timer_wheel:cover cfx_xlookup_free:ownership

formal_name  = $(subst :,_,$(1))
FORMAL_FILES = $(if $(call check_requested,formal), \
                 $(foreach job,$(filter $(FORMAL_SLOW),$(FORMAL_JOBS)) $(filter-out $(FORMAL_SLOW),$(FORMAL_JOBS)), \
                   $(FORMAL_DIR)/$(call formal_name,$(job)).result))

# A job passes only when SymbiYosys reports PASS. A failed, undecided or
# timed-out proof, or an unreached cover statement, fails the target.
define formal_rules
$(FORMAL_DIR)/$(call formal_name,$(1)).result: FORCE
	@mkdir -p $(FORMAL_DIR)
	@name=$(call formal_name,$(1)); \
	rm -rf $(FORMAL_DIR)/$$$$name; \
	start=$$$$(date +%s); \
	( cd dv/formal && timeout $(FORMAL_TIMEOUT) $(SBY) -f --prefix $(abspath $(FORMAL_DIR))/$(word 1,$(subst :, ,$(1))) \
	  $(word 1,$(subst :, ,$(1))).sby $(word 2,$(subst :, ,$(1))) ) > $(FORMAL_DIR)/$$$$name.log 2>&1; \
	code=$$$$?; seconds=$$$$(( $$$$(date +%s) - start )); \
	if [ $$$$code -eq 0 ] && grep -q 'DONE (PASS' $(FORMAL_DIR)/$$$$name.log; then \
	  result=PASS; \
	elif [ $$$$code -eq 124 ]; then \
	  result=TIMEOUT; \
	else \
	  result=FAIL; \
	fi; \
	{ echo "$$$$result formal $$$$name ($$$$seconds s)"; \
	  if [ $$$$result != PASS ]; then \
	    grep -E 'failed assertion|summary: engine' $(FORMAL_DIR)/$$$$name.log | sed 's/^/  /'; \
	    echo "  see $(FORMAL_DIR)/$$$$name.log"; \
	  fi; } > $$@; \
	cat $$@
endef

$(foreach job,$(FORMAL_JOBS),$(eval $(call formal_rules,$(job))))

# The table of results and seconds goes to summary.txt
formal: check-pool
	@command -v $(SBY) > /dev/null || { echo "FAIL formal: $(SBY) is not on PATH"; exit 1; }
	@printf '%-40s %-8s %s\n' job result seconds > $(FORMAL_DIR)/summary.txt
	@for result in $(FORMAL_FILES); do \
	  head -1 $$result 2> /dev/null | sed -E 's/^(\S+) formal (\S+) \(([0-9]+) s\)$$/\2 \1 \3/' \
	    | xargs -r printf '%-40s %-8s %s\n' >> $(FORMAL_DIR)/summary.txt; \
	done
	$(call check_summary,formal,$(FORMAL_FILES))
