[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16
timeout 600

[engines]
smtbmc yices

[script]
read_slang -I . -U SYNTHESIS --top rfa_cache_tags_formal rfa_cache_yield.v rfa_cache_update.v rfa_cache_lookup.v rfa_cache_match.v rfa_cache_victim.v rfa_cache_tags.v rfa_cache_tags_formal.sv
prep -top rfa_cache_tags_formal

[files]
../../rtl/rfa_defs.vh
../../rtl/rfa_widths.vh
../../rtl/rfa_cache_yield.v
../../rtl/rfa_cache_update.v
../../rtl/rfa_cache_lookup.v
../../rtl/rfa_cache_way.vh
../../rtl/rfa_cache_match.v
../../rtl/rfa_cache_victim.v
../../rtl/rfa_cache_tags.v
rfa_cache_tags_formal.sv
