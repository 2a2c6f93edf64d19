# The runner fills in @GOLD@ and @GATE@ with the rtl folders of the unchanged
# tree and of the mutant's copy.

# Two sets instead of 64, because eqy makes a partition of every matched bit of
# the flattened tag stage, and at four sets the proof already takes most of the
# runner's time-out. Nothing in the keep flag of a pressure yield depends on the
# set count.
[gold]
read_slang --top rfa_cache_tags -G NUM_SET=2 -I @GOLD@ @GOLD@/rfa_cache_yield.v @GOLD@/rfa_cache_update.v @GOLD@/rfa_cache_lookup.v @GOLD@/rfa_cache_match.v @GOLD@/rfa_cache_victim.v @GOLD@/rfa_cache_tags.v
prep -flatten -top rfa_cache_tags

[gate]
read_slang --top rfa_cache_tags -G NUM_SET=2 -I @GATE@ @GATE@/rfa_cache_yield.v @GATE@/rfa_cache_update.v @GATE@/rfa_cache_lookup.v @GATE@/rfa_cache_match.v @GATE@/rfa_cache_victim.v @GATE@/rfa_cache_tags.v
prep -flatten -top rfa_cache_tags

# The chain pin before the pick and the press decode are left out of the match,
# so that the keep flag is compared in one partition with the way records it is
# derived from. Cut at those nets, the chain pin would be a free input.
[match *]
gold-nomatch /(u_yield\.)?(chain_pin_next|chain_pin_before_pick|keep_press|keep_next|press_valid|load_press|load_evict|press_rec|pw_rec)/
gate-nomatch /(u_yield\.)?(chain_pin_next|chain_pin_before_pick|keep_press|keep_next|press_valid|load_press|load_evict|press_rec|pw_rec)/
gold-nomatch /view_rec|next_rec/
gate-nomatch /view_rec|next_rec/

[strategy simple]
use sat
depth 5
