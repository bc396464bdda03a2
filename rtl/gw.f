rtl/gw_pkg.sv
rtl/if/gw_blk_if.sv
rtl/if/gw_cell_if.sv
rtl/if/gw_cfg_if.sv
rtl/if/gw_ctl_if.sv
rtl/if/gw_job_if.sv
rtl/if/gw_lkp_if.sv
rtl/if/gw_rddata_if.sv
rtl/if/gw_rdreq_if.sv
rtl/if/gw_redc_if.sv
rtl/if/gw_row_if.sv
rtl/if/gw_wsrc_if.sv
rtl/ram/gw_ram_sp.sv
rtl/ram/gw_ram_1r1w.sv
