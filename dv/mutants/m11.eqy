# Equivalence of mutant m11 with the unchanged gw_fenc. Run from build/mutants after make mutants:
#   eqy -f -j 8 -d eqy/m11 ../../dv/mutants/m11.eqy
[gold]
read_slang --allow-toplevel-iface-ports --top gw_fenc base/rtl/gw_pkg.sv base/rtl/if/gw_cfg_if.sv base/rtl/if/gw_cell_if.sv base/rtl/if/gw_wsrc_if.sv base/rtl/if/gw_redc_if.sv base/rtl/gw_fenc_lane.sv base/rtl/gw_fenc_redc.sv base/rtl/gw_fenc.sv 
prep -top gw_fenc

[gate]
read_slang --allow-toplevel-iface-ports --top gw_fenc m11/tree/rtl/gw_pkg.sv m11/tree/rtl/if/gw_cfg_if.sv m11/tree/rtl/if/gw_cell_if.sv m11/tree/rtl/if/gw_wsrc_if.sv m11/tree/rtl/if/gw_redc_if.sv m11/tree/rtl/gw_fenc_lane.sv m11/tree/rtl/gw_fenc_redc.sv m11/tree/rtl/gw_fenc.sv 
prep -top gw_fenc

[strategy sat]
use sat
depth 5
