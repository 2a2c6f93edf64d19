[tasks]
depth2
depth3
depth4
depth8

[options]
mode prove
depth 4
timeout 300

[engines]
smtbmc yices

[script]
depth2: read_slang -I . -G DEPTH=2 --top rfa_fifo_formal rfa_fifo.v rfa_fifo_formal.sv
depth3: read_slang -I . -G DEPTH=3 --top rfa_fifo_formal rfa_fifo.v rfa_fifo_formal.sv
depth4: read_slang -I . -G DEPTH=4 --top rfa_fifo_formal rfa_fifo.v rfa_fifo_formal.sv
depth8: read_slang -I . -G DEPTH=8 --top rfa_fifo_formal rfa_fifo.v rfa_fifo_formal.sv
prep -top rfa_fifo_formal

[files]
../../rtl/rfa_defs.vh
../../rtl/rfa_widths.vh
../../rtl/rfa_fifo.v
rfa_fifo_formal.sv
