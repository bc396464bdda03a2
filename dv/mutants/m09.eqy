# m09 against the unchanged gw_desc, through dv/mutants/equiv.sh
#
# drain_settled is left unmatched, so its two versions sit inside the
# partition of the state register, and that partition takes gold's state.
# The reset value then only has to be shown unused in the cycle after reset,
# when the state is StIdle.

[gold]
read_slang --allow-toplevel-iface-ports --top gw_desc rtl/gw_pkg.sv rtl/if/gw_cfg_if.sv rtl/if/gw_ctl_if.sv rtl/if/gw_rdreq_if.sv rtl/if/gw_rddata_if.sv rtl/if/gw_job_if.sv rtl/if/gw_wsrc_if.sv rtl/gw_desc_fetch.sv rtl/gw_desc_check.sv rtl/gw_desc_run.sv rtl/gw_desc.sv
prep -top gw_desc

[gate]
read_slang --allow-toplevel-iface-ports --top gw_desc rtl/gw_pkg.sv rtl/if/gw_cfg_if.sv rtl/if/gw_ctl_if.sv rtl/if/gw_rdreq_if.sv rtl/if/gw_rddata_if.sv rtl/if/gw_job_if.sv rtl/if/gw_wsrc_if.sv rtl/gw_desc_fetch.sv rtl/gw_desc_check.sv rtl/gw_desc_run.sv build/equiv/m09/rtl/gw_desc.sv
prep -top gw_desc

[match gw_desc]
gold-nomatch drain_settled
gate-nomatch drain_settled

[partition gw_desc]
amend state

[strategy simple]
use sat
depth 5
