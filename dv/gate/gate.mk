# ============================================================================
# gate.mk : netlist checks of make pnr
# ============================================================================

GATE_DIR   := $(BUILD_DIR)/gate
gate_empty :=
gate_space := $(gate_empty) $(gate_empty)
CELL_MODELS = $(FLOW_HOME)/platforms/asap7/verilog/stdcell

# ---- Top-level test with laid-out units -------------------------------------
# The netlist of every unit in PNR_UNITS replaces its RTL in the top-level
# testbench, whose bound checkers and observation points need the RTL of the
# other units. Verilator takes no UDP, so the flops come from
# cfx_gate_cells.v instead of the library's sequential models.
GATE_TEST      := top_gate_smoke
GATE_NETLISTS   = $(foreach unit,$(PNR_UNITS),$(call pnr_results,$(unit))/6_final.v)
GATE_CELLS_VERILATOR = $(filter-out %_SEQ_RVT_TT_220101.v,$(wildcard $(CELL_MODELS)/asap7sc7p5t_*_RVT_TT_*.v)) \
                       $(CELL_MODELS)/empty.v dv/gate/cfx_gate_cells.v

# Build list without the RTL of the laid-out units, with absolute paths
$(GATE_DIR)/rtl.f: FORCE
	@mkdir -p $(GATE_DIR)
	@sed -e 's@//.*@@' -e '/^\s*$$/d' $(TOP_LIST) \
	  | grep -vE '(^|/)($(subst $(gate_space),|,$(strip $(PNR_UNITS))))\.v$$' \
	  | sed -e 's@^+incdir+@+incdir+$(abspath $(RTL_DIR))/@' -e 't' -e 's@^@$(abspath $(RTL_DIR))/@' > $@

# The netlist module keeps no parameters, so the overrides of the default
# build it was laid out from are dropped (PINNOTFOUND).
top_gate_TOP     := cfx_tb_top
top_gate_LISTS    = $(abspath $(GATE_DIR)/rtl.f)
top_gate_SOURCES  = $(TOP_TB_SOURCES) $(GATE_NETLISTS) $(GATE_CELLS_VERILATOR)
top_gate_FLAGS    = $(top_FLAGS) -Wno-PINNOTFOUND --timescale 1ns/10ps

top_gate_smoke_MODEL := top_gate
top_gate_smoke_ARGS  := +test=smoke

$(eval $(call model_rules,top_gate))
$(eval $(call test_rules,top_gate_smoke))
$(call model_stamp,top_gate): $(GATE_DIR)/rtl.f

.PHONY: gate-test
gate-test:
	@for netlist in $(GATE_NETLISTS); do \
	  test -f $$netlist || { echo "FAIL gate-test: no netlist $$netlist"; exit 1; }; \
	done
	@rm -f $(RESULT_DIR)/$(GATE_TEST).result
	@$(MAKE) --no-print-directory $(RESULT_DIR)/$(GATE_TEST).result > /dev/null || true
	@grep -q '^PASS' $(RESULT_DIR)/$(GATE_TEST).result 2> /dev/null \
	  && echo "PASS gate-test $(GATE_TEST) with the netlists of $(PNR_UNITS)" \
	  || { echo "FAIL gate-test $(GATE_TEST), see $(RESULT_DIR)/$(GATE_TEST).log"; exit 1; }

# ---- Reset from unknown state -----------------------------------------------
# Icarus runs the whole synthesized block from X with the library's own
# sequential models and the fakeram models of rtl/macros.
GATE_NETLIST ?= $(FLOW_RESULTS)/1_2_yosys.v
GATE_CELLS_ICARUS = $(wildcard $(CELL_MODELS)/asap7sc7p5t_*_RVT_TT_*.v)
IVERILOG ?= iverilog
VVP      ?= vvp

.PHONY: gate-reset
gate-reset:
	@test -f $(GATE_NETLIST) || { echo "FAIL gate-reset: no netlist $(GATE_NETLIST), run make synth"; exit 1; }
	@mkdir -p $(GATE_DIR)
	@$(IVERILOG) -g2005 -s cfx_gate_reset_tb -o $(GATE_DIR)/reset.vvp \
	  dv/gate/cfx_gate_reset_tb.v $(GATE_NETLIST) $(GATE_CELLS_ICARUS) \
	  $(addprefix $(RTL_DIR)/,$(shell sed -e 's@//.*@@' $(MACRO_LIST))) \
	  > $(GATE_DIR)/reset.log 2>&1 \
	  || { echo "FAIL gate-reset: netlist did not compile, see $(GATE_DIR)/reset.log"; exit 1; }
	@$(VVP) -n $(GATE_DIR)/reset.vvp >> $(GATE_DIR)/reset.log 2>&1; \
	  if grep -q '^PASS' $(GATE_DIR)/reset.log && ! grep -qE '^(FAIL|ERROR)' $(GATE_DIR)/reset.log; then \
	    echo "PASS gate-reset $(GATE_NETLIST)"; \
	  else \
	    grep -E '^(FAIL|ERROR)' $(GATE_DIR)/reset.log | head -5; \
	    echo "FAIL gate-reset, see $(GATE_DIR)/reset.log"; exit 1; \
	  fi
