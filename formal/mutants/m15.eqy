[gold]
read_slang gold/rtl/dky_pkg.sv gold/rtl/dky_hit_finder.sv --top dky_hit_finder
prep -top dky_hit_finder

[gate]
read_slang gate/rtl/dky_pkg.sv gate/rtl/dky_hit_finder.sv --top dky_hit_finder
prep -top dky_hit_finder

# The mutated register and what it reaches before the valid bit qualifies it
[match dky_hit_finder]
gold-nomatch masked_h1
gate-nomatch masked_h1
gold-nomatch valid_h1
gate-nomatch valid_h1
gold-nomatch over_h1
gate-nomatch over_h1
gold-nomatch tot_h1
gate-nomatch tot_h1
gold-nomatch tot_ok_h1
gate-nomatch tot_ok_h1
gold-nomatch hit_prev_h1
gate-nomatch hit_prev_h1
gold-nomatch g_slot_state*.write_here
gate-nomatch g_slot_state*.write_here

[strategy sby]
use sby
engine abc pdr
