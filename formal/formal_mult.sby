# gw_mult: no lookup increment is lost or duplicated. One task per counter
# bank, each proving every entry of that bank by 1-induction. The lanes tasks
# prove banks 0 and 7 again with one-entry lane buffers. They take about a
# quarter of an hour each, and two entries take the solver past half an hour.
[tasks]
bank0 direct
bank1 direct
bank2 direct
bank3 direct
bank4 direct
bank5 direct
bank6 direct
bank7 direct
lanes0 lanes
lanes7 lanes

[options]
mode prove
depth 1
direct: timeout 900
lanes: timeout 1800

[engines]
smtbmc bitwuzla

[script]
bank0: read_slang -D FORMAL -G TrackBank=0 -f files.f --top gw_mult_formal
bank1: read_slang -D FORMAL -G TrackBank=1 -f files.f --top gw_mult_formal
bank2: read_slang -D FORMAL -G TrackBank=2 -f files.f --top gw_mult_formal
bank3: read_slang -D FORMAL -G TrackBank=3 -f files.f --top gw_mult_formal
bank4: read_slang -D FORMAL -G TrackBank=4 -f files.f --top gw_mult_formal
bank5: read_slang -D FORMAL -G TrackBank=5 -f files.f --top gw_mult_formal
bank6: read_slang -D FORMAL -G TrackBank=6 -f files.f --top gw_mult_formal
bank7: read_slang -D FORMAL -G TrackBank=7 -f files.f --top gw_mult_formal
lanes0: read_slang -D FORMAL -G TrackBank=0 -G LaneDepth=1 -f files.f --top gw_mult_formal
lanes7: read_slang -D FORMAL -G TrackBank=7 -G LaneDepth=1 -f files.f --top gw_mult_formal
prep -top gw_mult_formal

[file files.f]
gw_pkg.sv
gw_cfg_if.sv
gw_lkp_if.sv
gw_redc_if.sv
gw_wsrc_if.sv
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
../rtl/ram/gw_ram_1r1w.sv
fakeregfile_128x64.sv
../rtl/gw_mult_bank.sv
../rtl/gw_mult.sv
gw_mult_formal.sv
