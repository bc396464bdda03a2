rtl/chk/gw_decomp_chk.sv
rtl/chk/gw_desc_chk.sv
rtl/chk/gw_fenc_chk.sv
rtl/chk/gw_mult_bank_chk.sv
rtl/chk/gw_mult_chk.sv
rtl/chk/gw_pad_chk.sv
rtl/chk/gw_rdma_chk.sv
rtl/chk/gw_regs_chk.sv
rtl/chk/gw_round_chk.sv
rtl/chk/gw_result_chk.sv
rtl/chk/gw_sched_chk.sv
rtl/chk/gw_tile_chk.sv
rtl/chk/gw_wdma_chk.sv
rtl/chk/gw_keccak_chk.sv
rtl/chk/gw_logup_mul_chk.sv
rtl/chk/gw_logup_table_chk.sv
rtl/chk/gw_logup_side_chk.sv
rtl/chk/gw_cover.sv
rtl/chk/gw_logup_helper_chk.sv
rtl/chk/gw_logup_chk.sv
