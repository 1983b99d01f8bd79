[tasks]
ownership
bound

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
ownership: read_slang -I . cfx_fifo.v cfx_ram_sp.v cfx_timer_wheel.v cfx_timer_wheel_formal.sv --top cfx_timer_wheel_formal
bound: read_slang -I . cfx_fifo.v cfx_ram_sp.v cfx_timer_wheel.v cfx_timer_wheel_formal.sv --top cfx_timer_wheel_formal -G READY_ALWAYS=1
prep -top cfx_timer_wheel_formal

[files]
../../rtl/include/cfx_defs.vh
../../rtl/common/cfx_fifo.v
../../rtl/common/cfx_ram_sp.v
../../rtl/timer/cfx_timer_wheel.v
cfx_timer_wheel_formal.sv
