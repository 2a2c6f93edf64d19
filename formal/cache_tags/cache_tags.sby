[tasks]
bmc

[options]
mode bmc
depth 6
timeout 1500

[engines]
smtbmc yices

[script]
read_slang -I . -U SYNTHESIS --top rfa_cache_tags_formal rfa_cache_yield.v rfa_cache_tags.v rfa_cache_tags_formal.sv
prep -top rfa_cache_tags_formal

[files]
../../rtl/rfa_defs.vh
../../rtl/rfa_widths.vh
../../rtl/rfa_cache_yield.v
../../rtl/rfa_cache_tags.v
rfa_cache_tags_formal.sv
