# ============================================================================
# unit.mk : RX ingress tests
# ============================================================================

MODELS += rx_default rx_small rx_asap7

rx_default_TOP     := tb_cfx_rx_ingress
rx_default_SOURCES := dv/checkers/cfx_fifo_checker.sv dv/checkers/cfx_rx_ingress_checker.sv \
                      dv/checkers/cfx_rx_rows_checker.sv \
                      dv/unit/rx/tb_cfx_rx_ingress.sv

# Smallest exchange hash, a login hash with a padded last chunk, and a
# maximum payload of an odd number of beats
rx_small_TOP     := tb_cfx_rx_ingress
rx_small_SOURCES := $(rx_default_SOURCES)
rx_small_FLAGS   := -GEXCH_LOG2=8 -GLOGIN_LOG2=6 -GMAX_PAYLOAD=260

# Synthesis view of the RAMs, with macro models in place of the macros
rx_asap7_TOP     := $(rx_default_TOP)
rx_asap7_SOURCES := $(rx_default_SOURCES)
rx_asap7_LISTS   := $(TOP_LIST) $(MACRO_LIST)
rx_asap7_FLAGS   := +define+CFX_ASAP7

TESTS += rx_default rx_small rx_asap7
