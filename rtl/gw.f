rtl/gw_pkg.sv
rtl/if/gw_cfg_if.sv
rtl/if/gw_ctl_if.sv
rtl/if/gw_rdreq_if.sv
rtl/if/gw_rddata_if.sv
rtl/if/gw_msg_if.sv
rtl/if/gw_job_if.sv
rtl/if/gw_blk_if.sv
rtl/if/gw_sched_if.sv
rtl/if/gw_row_if.sv
rtl/if/gw_gop_if.sv
rtl/if/gw_digest_if.sv
rtl/if/gw_kdigest_if.sv
rtl/if/gw_cell_if.sv
rtl/if/gw_lkp_if.sv
rtl/if/gw_redc_if.sv
rtl/if/gw_wsrc_if.sv
rtl/if/gw_inv_if.sv
rtl/if/gw_hlkp_if.sv
rtl/if/gw_cnt_if.sv
rtl/ram/gw_ram_sp.sv
rtl/ram/gw_ram_1r1w.sv
rtl/gw_skid.sv
rtl/gw_regs.sv
rtl/gw_desc_fetch.sv
rtl/gw_desc_check.sv
rtl/gw_desc_run.sv
rtl/gw_desc.sv
rtl/gw_rdma_req.sv
rtl/gw_rdma_align.sv
rtl/gw_rdma.sv
rtl/gw_pad.sv
rtl/gw_sched.sv
rtl/gw_round_rmd.sv
rtl/gw_round.sv
rtl/gw_result.sv
rtl/gw_keccak_seq.sv
rtl/gw_keccak_path.sv
rtl/gw_keccak.sv
rtl/gw_decomp.sv
rtl/gw_mult_bank.sv
rtl/gw_mult.sv
rtl/gw_tile_bank.sv
rtl/gw_tile_col.sv
rtl/gw_tile.sv
rtl/gw_fenc_lane.sv
rtl/gw_fenc_redc.sv
rtl/gw_fenc.sv
rtl/gw_wdma_cut.sv
rtl/gw_wdma.sv
rtl/gw_logup_mul.sv
rtl/gw_logup_ext.sv
rtl/gw_logup_pow.sv
rtl/gw_logup_table.sv
rtl/gw_logup_helper.sv
rtl/gw_logup_side.sv
rtl/gw_logup.sv
rtl/gw_top.sv
