# ============================================================================
# unit.mk : timer wheel and tick prescaler tests
# ============================================================================

MODELS += timer timer_small timer_mid timer_asap7

timer_TOP     := tb_cfx_timer_wheel
timer_SOURCES := dv/checkers/cfx_timer_wheel_checker.sv dv/unit/timer/tb_cfx_timer_wheel.sv

# Smallest build: 64 SSBs, one segment per row, the wheel RAM in flops
timer_small_TOP     := tb_cfx_timer_wheel
timer_small_SOURCES := $(timer_SOURCES)
timer_small_FLAGS   := -GSSB_LOG2=6

# 256 SSBs, four segments per row
timer_mid_TOP     := tb_cfx_timer_wheel
timer_mid_SOURCES := $(timer_SOURCES)
timer_mid_FLAGS   := -GSSB_LOG2=8

# Synthesis view: the wheel RAM on fakeram macro models
timer_asap7_TOP     := tb_cfx_timer_wheel
timer_asap7_SOURCES := $(timer_SOURCES)
timer_asap7_LISTS   := $(TOP_LIST) $(MACRO_LIST)
timer_asap7_FLAGS   := +define+CFX_ASAP7

TESTS += timer_order timer_order_seed2 timer_full timer_race timer_wrap timer_period \
         timer_reset timer_idle timer_random timer_random_seed2 timer_small_order \
         timer_small_full timer_small_reset timer_mid_random timer_asap7_full timer_asap7_random \
         timer_bound_p1 timer_bound_p2 timer_bound_p3 timer_bound_p63 timer_bound_p64

timer_order_MODEL := timer
timer_order_ARGS  := +test=order

timer_order_seed2_MODEL := timer
timer_order_seed2_ARGS  := +test=order
timer_order_seed2_SEED  := 2

timer_full_MODEL := timer
timer_full_ARGS  := +test=full

timer_race_MODEL := timer
timer_race_ARGS  := +test=race

timer_wrap_MODEL := timer
timer_wrap_ARGS  := +test=wrap

timer_period_MODEL := timer
timer_period_ARGS  := +test=period

timer_reset_MODEL := timer
timer_reset_ARGS  := +test=reset

timer_idle_MODEL := timer
timer_idle_ARGS  := +test=idle

timer_random_MODEL := timer
timer_random_ARGS  := +test=random

timer_random_seed2_MODEL := timer
timer_random_seed2_ARGS  := +test=random
timer_random_seed2_SEED  := 2

timer_small_order_MODEL := timer_small
timer_small_order_ARGS  := +test=order

timer_small_full_MODEL := timer_small
timer_small_full_ARGS  := +test=full

timer_small_reset_MODEL := timer_small
timer_small_reset_ARGS  := +test=reset

timer_mid_random_MODEL := timer_mid
timer_mid_random_ARGS  := +test=random

timer_asap7_full_MODEL := timer_asap7
timer_asap7_full_ARGS  := +test=full

timer_asap7_random_MODEL := timer_asap7
timer_asap7_random_ARGS  := +test=random

# Timeouts within the bounds of the specification, with an arm at every
# offset against the take position
timer_bound_p1_MODEL := timer
timer_bound_p1_ARGS  := +test=bound +period=1

timer_bound_p2_MODEL := timer
timer_bound_p2_ARGS  := +test=bound +period=2

timer_bound_p3_MODEL := timer
timer_bound_p3_ARGS  := +test=bound +period=3

timer_bound_p63_MODEL := timer
timer_bound_p63_ARGS  := +test=bound +period=63

timer_bound_p64_MODEL := timer
timer_bound_p64_ARGS  := +test=bound +period=64
