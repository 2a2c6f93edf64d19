[tasks]
init4
init8
init2_max4

[options]
mode prove
depth 4
timeout 300

[engines]
smtbmc yices

[script]
init4: read_slang -I . -G INIT=4 -G MAX=4 --top rfa_credit_cnt_formal rfa_credit_cnt.v rfa_credit_cnt_formal.sv
init8: read_slang -I . -G INIT=8 -G MAX=8 --top rfa_credit_cnt_formal rfa_credit_cnt.v rfa_credit_cnt_formal.sv
init2_max4: read_slang -I . -G INIT=2 -G MAX=4 --top rfa_credit_cnt_formal rfa_credit_cnt.v rfa_credit_cnt_formal.sv
prep -top rfa_credit_cnt_formal

[files]
../../rtl/rfa_defs.vh
../../rtl/rfa_widths.vh
../../rtl/rfa_credit_cnt.v
rfa_credit_cnt_formal.sv
