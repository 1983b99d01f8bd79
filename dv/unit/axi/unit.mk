# ============================================================================
# unit.mk : AXI manager tests
# ============================================================================

MODELS += axi_manager

axi_manager_TOP     := tb_cfx_axi_manager
axi_manager_SOURCES := dv/checkers/cfx_axi_arbiter_checker.sv dv/checkers/cfx_axi_checker.sv \
                       dv/checkers/cfx_axi_manager_checker.sv \
                       dv/unit/axi/tb_cfx_axi_manager.sv

TESTS += axi_manager axi_manager_seed2 axi_manager_seed3

axi_manager_seed2_MODEL := axi_manager
axi_manager_seed2_SEED  := 2
axi_manager_seed3_MODEL := axi_manager
axi_manager_seed3_SEED  := 3
