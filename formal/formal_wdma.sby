# gw_wdma: W beats only for accepted AWs, exactly awlen + 1 of them with
# WLAST on the last, at most 32 bursts outstanding, legal AWs, and each done
# exactly after the B of its command's last burst. The proof task closes by
# 1-induction. The cover task shows the checks are reached. The bmc task
# checks the same properties without the invariants from reset, because a
# 1-induction proof of a faulty design fails in its induction step, which
# gives no trace from reset.
[tasks]
prove
cover
bmc

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 14
bmc: mode bmc
bmc: depth 8
timeout 1200

[engines]
smtbmc bitwuzla

[script]
~bmc: read_slang -D FORMAL -f files.f --top gw_wdma_formal
bmc: read_slang -D FORMAL -D TARGETS_ONLY -f files.f --top gw_wdma_formal
prep -top gw_wdma_formal

[file files.f]
gw_pkg.sv
gw_cfg_if.sv
gw_wsrc_if.sv
gw_ram_1r1w.sv
fakeregfile_32x46.sv
gw_skid.sv
gw_wdma_cut.sv
gw_wdma.sv
gw_wdma_formal.sv

[files]
../rtl/gw_pkg.sv
../rtl/if/gw_cfg_if.sv
../rtl/if/gw_wsrc_if.sv
../rtl/ram/gw_ram_1r1w.sv
../dv/macros/fakeregfile_32x46.sv
../rtl/gw_skid.sv
../rtl/gw_wdma_cut.sv
../rtl/gw_wdma.sv
gw_wdma_formal.sv
