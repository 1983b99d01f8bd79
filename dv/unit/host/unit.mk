# ============================================================================
# unit.mk : register, host queue and register header tests
# ============================================================================

MODELS += host_regs host_regs_small host_queues host_queues_small host_header

host_regs_TOP     := tb_cfx_regs
host_regs_SOURCES := dv/checkers/cfx_regs_checker.sv dv/unit/host/tb_cfx_regs.sv

host_regs_small_TOP     := tb_cfx_regs
host_regs_small_SOURCES := $(host_regs_SOURCES)
host_regs_small_FLAGS   := -GEXCH_LOG2=8 -GLOGIN_LOG2=4 -GMAX_PAYLOAD=256

host_queues_TOP     := tb_cfx_host_queues
host_queues_SOURCES := dv/checkers/cfx_host_queues_checker.sv dv/checkers/cfx_uns_alloc_checker.sv \
                       dv/checkers/cfx_cmd_fetch_checker.sv dv/unit/host/tb_cfx_host_queues.sv

host_queues_small_TOP     := tb_cfx_host_queues
host_queues_small_SOURCES := $(host_queues_SOURCES)
host_queues_small_FLAGS   := -GEXCH_LOG2=8

# The header comparison is generated from the C header and the shared include,
# so a define missing on either side or a differing value fails the test.
HOST_HEADER_GEN := $(BUILD_DIR)/generated/host_header

$(HOST_HEADER_GEN)/cfx_header_table.c: $(RTL_DIR)/include/cfx_defs.vh sw/cfx_regs.h \
                                       dv/unit/host/header_check.py
	@mkdir -p $(HOST_HEADER_GEN)
	@python3 dv/unit/host/header_check.py --defs $(RTL_DIR)/include/cfx_defs.vh \
	  --header sw/cfx_regs.h --out $(HOST_HEADER_GEN) --cc $(CC)

$(BUILD_DIR)/models/host_header/built: $(HOST_HEADER_GEN)/cfx_header_table.c

host_header_TOP     := tb_cfx_regs_header
host_header_SOURCES := dv/unit/host/tb_cfx_regs_header.sv $(HOST_HEADER_GEN)/cfx_header_table.c
host_header_FLAGS   := +incdir+$(HOST_HEADER_GEN)

TESTS += host_regs host_regs_seed2 host_regs_small host_queues host_queues_seed2 \
         host_queues_seed3 host_queues_small host_queues_rate host_header

host_regs_seed2_MODEL   := host_regs
host_regs_seed2_SEED    := 2
host_queues_seed2_MODEL := host_queues
host_queues_seed2_SEED  := 2
host_queues_seed3_MODEL := host_queues
host_queues_seed3_SEED  := 3

# Command intake rate at read latencies of 0, 16 and 128 cycles
host_queues_rate_MODEL := host_queues
host_queues_rate_ARGS  := +rate
