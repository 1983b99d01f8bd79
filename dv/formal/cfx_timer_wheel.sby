[tasks]
ownership proof
bound proof
choice proof
cover

[options]
proof: mode prove
proof: depth 3
cover: mode cover
cover: depth 20

[engines]
smtbmc bitwuzla

[script]
ownership: read_slang -I . cfx_fifo.v cfx_ram_sp.v cfx_timer_wheel.v cfx_timer_wheel_formal.sv --top cfx_timer_wheel_formal
bound: read_slang -I . cfx_fifo.v cfx_ram_sp.v cfx_timer_wheel.v cfx_timer_wheel_formal.sv --top cfx_timer_wheel_formal -G READY_ALWAYS=1
choice: read_slang -I . cfx_fifo.v cfx_ram_sp.v cfx_timer_wheel.v cfx_timer_wheel_formal.sv --top cfx_timer_wheel_formal -G CHOICE=1
cover: read_slang -I . cfx_fifo.v cfx_ram_sp.v cfx_timer_wheel.v cfx_timer_wheel_formal.sv --top cfx_timer_wheel_formal -G READY_ALWAYS=1
prep -top cfx_timer_wheel_formal

[files]
../../rtl/include/cfx_defs.vh
../../rtl/common/cfx_fifo.v
../../rtl/common/cfx_ram_sp.v
../../rtl/timer/cfx_timer_wheel.v
cfx_timer_wheel_formal.sv
