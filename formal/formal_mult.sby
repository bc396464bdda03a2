# gw_mult: no lookup increment is lost or duplicated, for any entry in any
# bank. The default task has no lane buffers, the lanes task has the four
# entries of the Keccak build. The invariants are 1-inductive, and the base
# case runs four cycles from reset and from each warm start of the harness.
[tasks]
default
lanes

[options]
mode prove
depth 4
timeout 2400

[engines]
smtbmc bitwuzla

[script]
default: read_slang -D FORMAL -G LaneDepth=0 -f files.f --top gw_mult_formal
lanes: read_slang -D FORMAL -G LaneDepth=4 -f files.f --top gw_mult_formal
prep -top gw_mult_formal

[file files.f]
gw_pkg.sv
gw_cfg_if.sv
gw_lkp_if.sv
gw_redc_if.sv
gw_wsrc_if.sv
gw_cnt_if.sv
gw_ram_1r1w.sv
fakeregfile_128x64.sv
gw_mult_bank.sv
gw_mult.sv
gw_mult_formal.sv

[files]
../rtl/gw_pkg.sv
../rtl/if/gw_cfg_if.sv
../rtl/if/gw_lkp_if.sv
../rtl/if/gw_redc_if.sv
../rtl/if/gw_wsrc_if.sv
../rtl/if/gw_cnt_if.sv
../rtl/ram/gw_ram_1r1w.sv
fakeregfile_128x64.sv
../rtl/gw_mult_bank.sv
../rtl/gw_mult.sv
gw_mult_formal.sv
