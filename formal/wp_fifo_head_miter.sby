# Registered-head FIFO against the forms it replaced

[tasks]
fifo_reghead_d2_w96 reghead d2 w96 prove
fifo_reghead_d2_w8 reghead d2 w8 prove
fifo_reghead_d3_w8 reghead d3 w8 prove
fifo_reghead_d4_w8 reghead d4 w8 prove
fifo_reghead_d5_w8 reghead d5 w8 prove
head_fifo_d2_w89 headfifo d2 w89 prove
head_fifo_d2_w8 headfifo d2 w8 prove
fifo_head_d2_w8 fifohead d2 w8 prove
fifo_head_d3_w8 fifohead d3 w8 prove
fifo_head_d4_w8 fifohead d4 w8 prove
fifo_head_d5_w8 fifohead d5 w8 prove
fifo_head_d4_w18 fifohead d4 w18 prove
fifo_head_d4_w22 fifohead d4 w22 prove
fifo_head_d4_w260 fifohead d4 w260 prove
cover_fifo_reghead_d4 reghead d4 w8 cover
cover_head_fifo_d2 headfifo d2 w8 cover
cover_fifo_head_d4 fifohead d4 w8 cover

[options]
timeout 300
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang --top wp_fifo_head_miter -f options.f -f sources.f
prep -top wp_fifo_head_miter

[file options.f]
reghead: -G FORM=0
headfifo: -G FORM=1
fifohead: -G FORM=2
d2: -G DEPTH=2
d3: -G DEPTH=3
d4: -G DEPTH=4
d5: -G DEPTH=5
w8: -G WIDTH=8
w18: -G WIDTH=18
w22: -G WIDTH=22
w89: -G WIDTH=89
w96: -G WIDTH=96
w260: -G WIDTH=260

[file sources.f]
rtl/common/wp_fifo.sv
rtl/common/wp_fifo_head.sv
gold/gold_wp_fifo.sv
gold/gold_wp_fifo_head.sv
gold/gold_wp_head_fifo.sv
formal/wp_fifo_head_miter.sv

[files]
rtl ../rtl
formal ../formal
gold ../build/formal/fifo_gold
