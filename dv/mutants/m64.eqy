# m64 against the unchanged gw_round, through dv/mutants/equiv.sh
#
# The mutated tie-off sits in the branch that a build without RIPEMD
# elaborates, where the carry-save load takes it only in a RIPEMD-160 batch,
# which that build never runs. A build with RIPEMD does not elaborate the
# line at all, so the default build is the one to prove. The tie-off itself
# is left unmatched, so only the logic it feeds has to agree.

[gold]
read_slang --allow-toplevel-iface-ports --top gw_round rtl/gw_pkg.sv rtl/if/gw_cfg_if.sv rtl/if/gw_sched_if.sv rtl/if/gw_row_if.sv rtl/if/gw_digest_if.sv rtl/gw_round_rmd.sv rtl/gw_round.sv
prep -top gw_round

[gate]
read_slang --allow-toplevel-iface-ports --top gw_round rtl/gw_pkg.sv rtl/if/gw_cfg_if.sv rtl/if/gw_sched_if.sv rtl/if/gw_row_if.sv rtl/if/gw_digest_if.sv rtl/gw_round_rmd.sv build/equiv/m64/rtl/gw_round.sv
prep -top gw_round

[match gw_round]
gold-nomatch rmd_load_carry_word
gate-nomatch rmd_load_carry_word

[strategy simple]
use sat
depth 5
