# Top-level tests of gw_top on the C++ harness
ifndef GW_TOP_MK
GW_TOP_MK := 1

include dv/model/tests.mk

VERILATOR ?= verilator
RTL_F     ?= rtl/gw.f
MACRO_F   ?= dv/macros/macros.f
CHK_F     ?= rtl/chk/gw_chk.f
VLT       ?= rtl/lint/verilator.vlt

# Harness builds: top1 and top2 hold one and two gw_top of the default build,
# topk1 and topk2 the same with the Keccak path (KECCAK 1), topr1 one with the
# RIPEMD-160 path (RIPEMD 1), and topf1 and topf2 the full build with both
# paths. The letter l adds the logUp path (LOGUP 1): topfl1 and topfl2 are
# the full build with it and topl1 the build with the logUp path alone. A
# test names its build in top_<name>_BUILD, and top1 is the default.
TOP_SOURCES ?= -f $(RTL_F) -f $(MACRO_F) -f $(CHK_F)
TOP_RTL     := $(wildcard $(shell cat $(RTL_F) $(MACRO_F) $(CHK_F) 2>/dev/null)) dv/top/gw_harness.sv
TOP_CPP     := dv/top/harness.cpp dv/top/tests.cpp
TOP_EXTRA   ?=
TOP_CFLAGS  := -std=c++17 -O2 -I$(CURDIR)/dv/model -I$(CURDIR)/dv/top
TOP_VFLAGS  := --cc --exe --build -j $(VERIF_JOBS) --assert --x-assign unique --x-initial unique \
               -Wno-fatal --top-module gw_harness $(wildcard $(VLT)) dv/top/gw_harness.vlt

# Verilator's own make does not see the model library, so the old binary goes
# first to force the link. The letters of the build name give its paths and
# the digit its instances.
top_instances = $(subst l,,$(subst k,,$(subst r,,$(subst f,,$1))))
top_keccak    = $(if $(findstring k,$1)$(findstring f,$1),1,0)
top_ripemd    = $(if $(findstring r,$1)$(findstring f,$1),1,0)
top_logup     = $(if $(findstring l,$1),1,0)

$(VERIF_BUILD)/top%/Vgw_harness: $(MODEL_LIB) $(TOP_CPP) dv/top/harness.h $(TOP_RTL) $(TOP_EXTRA)
	rm -f $@
	$(VERILATOR) $(TOP_VFLAGS) --Mdir $(@D) -GINSTANCES=$(call top_instances,$*) \
	  -GKECCAK=$(call top_keccak,$*) -GRIPEMD=$(call top_ripemd,$*) -GLOGUP=$(call top_logup,$*) \
	  $(if $(findstring l,$*),+define+GW_HARNESS_LOGUP) \
	  $(TOP_SOURCES) dv/top/gw_harness.sv $(abspath $(TOP_CPP) $(TOP_EXTRA)) \
	  -CFLAGS "$(TOP_CFLAGS) -DGW_KECCAK_BUILD=$(call top_keccak,$*) -DGW_RIPEMD_BUILD=$(call top_ripemd,$*) \
	    -DGW_LOGUP_BUILD=$(call top_logup,$*)" \
	  -LDFLAGS "$(abspath $(MODEL_LIB)) -lcrypto"

# Every test has its own fixed seed. The acceptance runs in CI are sized to
# keep the whole suite within a few minutes; top_long below runs the full
# range of the requirements.
TOP_TESTS := accept accept_mont lengths page_cross exact_fill exact_fill_col one_pad_row continuation empty \
             back_to_back latency latency_mont latency_col latency_koalabear latency_goldilocks first_cycle \
             reset_mid accept_koalabear accept_goldilocks accept_col read_error write_error malformed \
             start_error abort record_error cring_full errors_random two_instances occupancy_row occupancy_col \
             skip_cases abort_commit abort_outstanding_field reset_regs accept_col_mont accept_col_koalabear \
             accept_col_koalabear_mont accept_col_goldilocks read_outstanding reset_traffic ring_wrap \
             search_tail_halt irq_clear errors_random_desc_read errors_random_check errors_random_chain \
             dr16_digest_wait dr16_digest_wait_goldilocks dr17_desc_interleave malformed_rank \
             doorbell_in_fetch abort_check abort_error two_faults dr17_desc_outstanding \
             write_outstanding write_outstanding_goldilocks rate_col_pad rate_read rate_skew \
             abort_sweep abort_sweep_random ring_full ring_full_two read_ranges ring_max desc_page_split \
             chain_region_edges read_ranges_ring8 \
             errors_random_col errors_random_col_goldilocks errors_random_abort_mont \
             errors_random_abort_col errors_random_abort_goldilocks \
             shapes_col shapes_col_koalabear_mont shapes_col_goldilocks shapes_row_goldilocks \
             hold_channels hold_channels_col_goldilocks hold_channels_mont \
             latency_col_mont latency_col_goldilocks \
             dr21_abort_wready dr21_abort_wready_col dr21_abort_wready_wvalid dr21_abort_wready_berror \
             dr21_abort_wready_sweep dr21_abort_wready_sweep_col reset_pins layout_switch read_error_beats \
             desc_err_abort desc_err_werr

top_accept_ARGS             := +test=accept +seed=101 +batch=1:200:96 +batch=1:6:4096 +batch=1:3:1024
top_accept_mont_ARGS        := +test=accept +seed=102 +mont +batch=1:200:96 +batch=1:6:4096 +tag=_mont
top_lengths_ARGS            := +test=lengths +seed=103
top_page_cross_ARGS         := +test=page_cross +seed=104
top_exact_fill_ARGS         := +test=exact_fill +seed=105
top_exact_fill_col_ARGS     := +test=exact_fill +seed=106 +layout=col +tag=_col
top_one_pad_row_ARGS        := +test=one_pad_row +seed=107
top_continuation_ARGS       := +test=continuation +seed=108
top_empty_ARGS              := +test=empty +seed=109
top_back_to_back_ARGS       := +test=back_to_back +seed=110
top_latency_ARGS            := +test=latency +seed=111 +fixed
top_latency_mont_ARGS       := +test=latency +seed=112 +fixed +mont +tag=_mont
top_latency_col_ARGS        := +test=latency +seed=113 +fixed +layout=col +tag=_col
top_latency_koalabear_ARGS  := +test=latency +seed=114 +fixed +field=koalabear +tag=_koalabear
top_latency_goldilocks_ARGS := +test=latency +seed=115 +fixed +field=goldilocks +tag=_goldilocks
top_first_cycle_ARGS        := +test=first_cycle +seed=116
top_reset_mid_ARGS          := +test=reset_mid +seed=117
top_accept_koalabear_ARGS   := +test=accept +seed=118 +field=koalabear +mont +batch=1:40:128 +batch=1:3:2048 \
                               +tag=_koalabear
top_accept_goldilocks_ARGS  := +test=accept +seed=119 +field=goldilocks +batch=1:30:128 +batch=1:2:1024 \
                               +tag=_goldilocks
top_accept_col_ARGS         := +test=accept +seed=120 +layout=col +batch=1:40:128 +batch=1:3:2048 +tag=_col
top_read_error_ARGS         := +test=read_error +seed=121
top_write_error_ARGS        := +test=write_error +seed=122
top_malformed_ARGS          := +test=malformed +seed=123
top_start_error_ARGS        := +test=start_error +seed=124
top_abort_ARGS              := +test=abort +seed=125
top_record_error_ARGS       := +test=record_error +seed=126
top_cring_full_ARGS         := +test=cring_full +seed=127
top_errors_random_ARGS      := +test=errors_random +seed=128 +rounds=10
top_two_instances_ARGS      := +test=two_instances +seed=129 +rounds=3
top_two_instances_BUILD     := 2
top_occupancy_row_ARGS      := +test=occupancy +seed=130 +fixed +target=90 +tag=_row
top_occupancy_col_ARGS      := +test=occupancy +seed=131 +fixed +layout=col +target=80 +tag=_col
top_skip_cases_ARGS         := +test=skip_cases +seed=132
top_abort_commit_ARGS       := +test=abort_commit +seed=133 +fixed
top_abort_outstanding_field_ARGS := +test=abort_outstanding_field +seed=134
top_reset_regs_ARGS         := +test=reset_regs +seed=135
top_accept_col_mont_ARGS    := +test=accept +seed=136 +layout=col +mont +batch=1:20:128 +batch=1:2:1024 \
                               +tag=_col_mont
top_accept_col_koalabear_ARGS := +test=accept +seed=137 +layout=col +field=koalabear +batch=1:20:128 \
                                 +batch=1:2:1024 +tag=_col_koalabear
top_accept_col_koalabear_mont_ARGS := +test=accept +seed=138 +layout=col +field=koalabear +mont \
                                      +batch=1:20:128 +batch=1:2:1024 +tag=_col_koalabear_mont
top_accept_col_goldilocks_ARGS := +test=accept +seed=139 +layout=col +field=goldilocks +batch=1:20:128 \
                                  +batch=1:2:1024 +tag=_col_goldilocks
top_read_outstanding_ARGS   := +test=accept +seed=140 +fixed +batch=2:2:1800 +reads=8 +tag=_read_outstanding
top_reset_traffic_ARGS      := +test=reset_mid +seed=141 +reset_beats=1 +traffic +tag=_traffic
top_ring_wrap_ARGS          := +test=ring_wrap +seed=142
top_search_tail_halt_ARGS   := +test=search_tail_halt +seed=143
top_irq_clear_ARGS          := +test=irq_clear +seed=144 +fixed
top_errors_random_desc_read_ARGS := +test=errors_random +seed=145 +rounds=12 +kinds=5,6,7 +entries=20 +dring_log2=5 \
                                    +tag=_desc_read
top_errors_random_check_ARGS     := +test=errors_random +seed=146 +rounds=24 +kinds=8,9,9 +tag=_check
top_errors_random_chain_ARGS     := +test=errors_random +seed=147 +rounds=4 +kinds=10,0 +tag=_chain
top_dr16_digest_wait_ARGS        := +test=dr16_digest_wait +seed=148 +b_delay=800:1000 +w_ready=1
top_dr16_digest_wait_goldilocks_ARGS := +test=dr16_digest_wait +seed=149 +b_delay=800:1000 +w_ready=1 \
                                        +field=goldilocks +tag=_goldilocks
top_dr17_desc_interleave_ARGS    := +test=dr17_desc_interleave +seed=150 +r_delay=1:300 +b_delay=50:600 \
                                    +w_ready=0.5
top_malformed_rank_ARGS          := +test=malformed_rank +seed=151
top_doorbell_in_fetch_ARGS       := +test=doorbell_in_fetch +seed=154 +fixed
top_abort_check_ARGS             := +test=abort_check +seed=155
top_abort_error_ARGS             := +test=abort_error +seed=156
top_two_faults_ARGS              := +test=two_faults +seed=157
top_dr17_desc_outstanding_ARGS   := +test=dr17_desc_outstanding +seed=158
top_write_outstanding_ARGS       := +test=accept +seed=152 +batch=2:2:1800 +b_delay=100:120 +w_ready=1 \
                                    +writes=32 +tag=_write_outstanding
top_write_outstanding_goldilocks_ARGS := +test=accept +seed=153 +batch=2:2:1800 +b_delay=100:120 +w_ready=1 \
                                         +field=goldilocks +writes=32 +tag=_write_outstanding_goldilocks
top_rate_col_pad_ARGS       := +test=rate_col_pad +seed=7101 +fixed +target=80
top_rate_read_ARGS          := +test=rate_read +seed=7102 +fixed +blocks=128
top_rate_skew_ARGS          := +test=rate_skew +seed=7103 +fixed +blocks=128
top_abort_sweep_ARGS             := +test=abort_sweep +seed=165 +fixed
top_abort_sweep_random_ARGS      := +test=abort_sweep +seed=166 +points=160 +tag=_random
top_ring_full_ARGS               := +test=ring_full +seed=167 +r_delay=1:200
top_ring_full_two_ARGS           := +test=ring_full +seed=168 +dring_log2=1 +tag=_two
top_read_ranges_ARGS             := +test=read_ranges +seed=169 +rounds=12 +r_delay=1:200
top_ring_max_ARGS                := +test=ring_max +seed=170 +r_delay=1:200
top_desc_page_split_ARGS         := +test=desc_page_split +seed=171 +r_delay=1:150
top_chain_region_edges_ARGS      := +test=chain_region_edges +seed=172
top_read_ranges_ring8_ARGS       := +test=read_ranges +seed=173 +rounds=16 +dring_log2=3 +tag=_ring8
top_errors_random_col_ARGS       := +test=errors_random +seed=181 +rounds=12 +layout=col +tag=_col
top_errors_random_col_goldilocks_ARGS := +test=errors_random +seed=182 +rounds=10 +layout=col +field=goldilocks \
                                         +tag=_col_goldilocks
top_errors_random_abort_mont_ARGS := +test=errors_random +seed=183 +rounds=16 +kinds=2,1 +mont +abort_span \
                                     +tag=_abort_mont
top_errors_random_abort_col_ARGS  := +test=errors_random +seed=184 +rounds=12 +kinds=2,1 +layout=col \
                                     +field=koalabear +mont +abort_span +tag=_abort_col
top_errors_random_abort_goldilocks_ARGS := +test=errors_random +seed=185 +rounds=12 +kinds=2,1 \
                                           +field=goldilocks +abort_span +tag=_abort_goldilocks
top_shapes_col_ARGS              := +test=shapes +seed=186 +layout=col +tag=_col
top_shapes_col_koalabear_mont_ARGS := +test=shapes +seed=187 +layout=col +field=koalabear +mont \
                                      +blocks=1,2,9,12 +tag=_col_koalabear_mont
top_shapes_col_goldilocks_ARGS   := +test=shapes +seed=188 +layout=col +field=goldilocks \
                                    +blocks=0,1,2,3,9,12 +tag=_col_goldilocks
top_shapes_row_goldilocks_ARGS   := +test=shapes +seed=189 +layout=row +field=goldilocks +blocks=0,1,2 \
                                    +extras=0,1,17,18,19,40 +tag=_row_goldilocks
top_hold_channels_ARGS           := +test=hold_channels +seed=190 +rounds=8
top_hold_channels_col_goldilocks_ARGS := +test=hold_channels +seed=191 +rounds=8 +layout=col +field=goldilocks \
                                         +tag=_col_goldilocks
top_hold_channels_mont_ARGS      := +test=hold_channels +seed=192 +rounds=8 +mont +b_delay=200:900 +tag=_mont
top_latency_col_mont_ARGS        := +test=latency +seed=193 +fixed +layout=col +mont +tag=_col_mont
top_latency_col_goldilocks_ARGS  := +test=latency +seed=194 +fixed +layout=col +field=goldilocks \
                                    +tag=_col_goldilocks
top_dr21_abort_wready_ARGS       := +test=dr21_abort_wready +seed=195
top_dr21_abort_wready_col_ARGS   := +test=dr21_abort_wready +seed=196 +layout=col +after_beats=20000 +tag=_col
top_dr21_abort_wready_wvalid_ARGS := +test=dr21_abort_wready +seed=197 +wvalid +after_beats=30000 +tag=_wvalid
top_dr21_abort_wready_berror_ARGS := +test=dr21_abort_wready +seed=198 +berror +tag=_berror
top_dr21_abort_wready_sweep_ARGS := +test=dr21_abort_wready +seed=200 +sweep +rounds=6 +tag=_sweep
top_dr21_abort_wready_sweep_col_ARGS := +test=dr21_abort_wready +seed=210 +sweep +rounds=6 +layout=col \
                                        +tag=_sweep_col
top_reset_pins_ARGS              := +test=reset_pins +seed=199
top_layout_switch_ARGS           := +test=layout_switch +seed=212
top_read_error_beats_ARGS        := +test=read_error_beats +seed=213 +r_delay=1:40
top_desc_err_abort_ARGS          := +test=desc_err +seed=214 +abort_after=3000 +tag=_abort
top_desc_err_werr_ARGS           := +test=desc_err +seed=215 +werr +tag=_werr

# Keccak-256 and SHA3-256 batches run on the Keccak build. A few SHA-256
# tests run there too, and the default build must reject Keccak batch-starts.
TOP_KEC_TESTS := kec_accept kec_accept_koalabear kec_accept_goldilocks kec_accept_col kec_accept_col_mont \
                 kec_accept_col_koalabear kec_accept_col_goldilocks kec_lengths kec_page_cross \
                 kec_known_answers kec_exact_fill kec_exact_fill_col kec_switch kec_read_error \
                 kec_write_error kec_abort kec_abort_outstanding kec_dr21_abort_wready \
                 kec_dr21_abort_wready_col kec_malformed kec_reset_mid kec_two_hashes kec_id \
                 kec_errors_random kec_errors_random_col kec_digest_wait kec_hold_channels \
                 kec_occupancy_row kec_occupancy_col kec_latency kec_latency_mont kec_latency_goldilocks \
                 kec_latency_col kec_latency_col_mont kec_latency_col_goldilocks \
                 kec_sha_accept kec_sha_accept_col kec_sha_continuation kec_sha_malformed kec_sha_errors_random \
                 kec_sha_latency kec_sha_latency_col \
                 kec_not_built kec_id_default kec_read_error_beats kec_result_hold kec_result_hold_col \
                 kec_rank kec_rank_default kec_rows_large kec_read_ranges kec_abort_sweep

top_kec_accept_ARGS         := +test=accept +seed=301 +hash=both +batch=1:200:96 +batch=1:6:4096 +batch=1:3:1024 \
                               +tag=_kec
top_kec_accept_koalabear_ARGS := +test=accept +seed=302 +hash=both +field=koalabear +mont +batch=1:40:160 \
                                 +batch=1:3:2048 +tag=_kec_koalabear
top_kec_accept_goldilocks_ARGS := +test=accept +seed=303 +hash=both +field=goldilocks +batch=1:30:160 \
                                  +batch=1:2:1024 +tag=_kec_goldilocks
top_kec_accept_col_ARGS     := +test=accept +seed=304 +hash=both +layout=col +batch=1:40:160 +batch=1:3:2048 \
                               +tag=_kec_col
top_kec_accept_col_mont_ARGS := +test=accept +seed=305 +hash=both +layout=col +mont +batch=1:20:160 \
                                +batch=1:2:1024 +tag=_kec_col_mont
top_kec_accept_col_koalabear_ARGS := +test=accept +seed=306 +hash=both +layout=col +field=koalabear \
                                     +batch=1:20:160 +batch=1:2:1024 +tag=_kec_col_koalabear
top_kec_accept_col_goldilocks_ARGS := +test=accept +seed=307 +hash=both +layout=col +field=goldilocks \
                                      +batch=1:20:160 +batch=1:2:1024 +tag=_kec_col_goldilocks
top_kec_lengths_ARGS        := +test=kec_lengths +seed=308
top_kec_page_cross_ARGS     := +test=kec_page_cross +seed=309
top_kec_known_answers_ARGS  := +test=kec_known_answers +seed=310
top_kec_exact_fill_ARGS     := +test=kec_exact_fill +seed=311
top_kec_exact_fill_col_ARGS := +test=kec_exact_fill +seed=312 +layout=col +tag=_col
top_kec_switch_ARGS         := +test=kec_switch +seed=313
top_kec_read_error_ARGS     := +test=kec_read_error +seed=314
top_kec_write_error_ARGS    := +test=write_error +seed=315 +hash=keccak +tag=_kec
top_kec_abort_ARGS          := +test=kec_abort +seed=316
top_kec_abort_outstanding_ARGS := +test=abort +seed=317 +hash=sha3 +tag=_kec_outstanding
top_kec_dr21_abort_wready_ARGS := +test=dr21_abort_wready +seed=318 +hash=keccak +after_beats=5000 +tag=_kec
top_kec_dr21_abort_wready_col_ARGS := +test=dr21_abort_wready +seed=319 +hash=sha3 +layout=col +wvalid \
                                      +after_beats=20000 +tag=_kec_col
top_kec_malformed_ARGS      := +test=kec_malformed +seed=320
top_kec_reset_mid_ARGS      := +test=reset_mid +seed=321 +hash=keccak +first_access +tag=_kec
top_kec_two_hashes_ARGS     := +test=two_hashes +seed=322 +rounds=3
top_kec_id_ARGS             := +test=id +seed=323 +instances=2 +tag=_kec
top_kec_errors_random_ARGS  := +test=errors_random +seed=324 +hash=keccak +rounds=12 +kinds=0,1,2,3,4,5,6,8,9 \
                               +tag=_kec
top_kec_errors_random_col_ARGS := +test=errors_random +seed=325 +hash=sha3 +layout=col +field=goldilocks \
                                  +rounds=8 +kinds=0,1,2,4 +tag=_kec_col
top_kec_digest_wait_ARGS    := +test=dr16_digest_wait +seed=326 +hash=keccak +b_delay=800:1000 +w_ready=1 \
                               +tag=_kec
top_kec_hold_channels_ARGS  := +test=hold_channels +seed=327 +hash=sha3 +rounds=4 +tag=_kec
top_kec_occupancy_row_ARGS  := +test=occupancy +seed=328 +fixed +hash=keccak +target=90 +tag=_kec_row
top_kec_occupancy_col_ARGS  := +test=occupancy +seed=329 +fixed +hash=keccak +layout=col +target=80 +tag=_kec_col
top_kec_latency_ARGS        := +test=latency +seed=330 +fixed +hash=keccak +height=256 +slack=300 +tag=_kec
top_kec_latency_mont_ARGS   := +test=latency +seed=331 +fixed +hash=keccak +height=256 +slack=300 +mont \
                               +tag=_kec_mont
top_kec_latency_goldilocks_ARGS := +test=latency +seed=332 +fixed +hash=keccak +height=256 +slack=300 \
                                   +field=goldilocks +tag=_kec_goldilocks
top_kec_latency_col_ARGS    := +test=latency +seed=333 +fixed +hash=keccak +height=256 +slack=600 +layout=col \
                               +tag=_kec_col
top_kec_latency_col_mont_ARGS := +test=latency +seed=334 +fixed +hash=keccak +height=256 +slack=600 +layout=col \
                                 +mont +tag=_kec_col_mont
top_kec_latency_col_goldilocks_ARGS := +test=latency +seed=335 +fixed +hash=keccak +height=256 +slack=600 \
                                       +layout=col +field=goldilocks +tag=_kec_col_goldilocks
top_kec_sha_accept_ARGS     := +test=accept +seed=336 +batch=1:200:96 +batch=1:6:4096 +batch=1:3:1024 +tag=_kec_sha
top_kec_sha_accept_col_ARGS := +test=accept +seed=337 +layout=col +batch=1:40:128 +batch=1:3:2048 +tag=_kec_sha_col
top_kec_sha_continuation_ARGS := +test=continuation +seed=338 +tag=_kec_sha
top_kec_sha_malformed_ARGS  := +test=malformed +seed=339 +tag=_kec_sha
top_kec_sha_errors_random_ARGS := +test=errors_random +seed=340 +rounds=10 +tag=_kec_sha
top_kec_sha_latency_ARGS    := +test=latency +seed=341 +fixed +tag=_kec_sha
top_kec_sha_latency_col_ARGS := +test=latency +seed=342 +fixed +layout=col +tag=_kec_sha_col
top_kec_not_built_ARGS      := +test=kec_not_built +seed=343
top_kec_id_default_ARGS     := +test=id +seed=344 +instances=2 +tag=_default
top_kec_read_error_beats_ARGS := +test=read_error_beats +seed=345 +fixed +tag=_kec
top_kec_result_hold_ARGS    := +test=result_hold +seed=346 +hash=keccak +hold=3000 +tag=_kec
top_kec_result_hold_col_ARGS := +test=result_hold +seed=347 +hash=sha3 +layout=col +field=goldilocks +hold=6000 \
                                +tag=_kec_col
top_kec_rank_ARGS           := +test=kec_rank +seed=348 +tag=_kec
top_kec_rank_default_ARGS   := +test=kec_rank +seed=349 +tag=_default
top_kec_rows_large_ARGS     := +test=kec_rows_large +seed=350
top_kec_read_ranges_ARGS    := +test=read_ranges +seed=351 +hash=both +rounds=12 +r_delay=1:200 +tag=_kec
top_kec_abort_sweep_ARGS    := +test=abort_sweep +seed=352 +fixed +hash=keccak +tag=_kec

$(foreach t,$(filter-out kec_not_built kec_id_default kec_two_hashes kec_id kec_rank_default,$(TOP_KEC_TESTS)),\
  $(eval top_$t_BUILD := k1))
top_kec_two_hashes_BUILD    := k2
top_kec_id_BUILD            := k2
top_kec_id_default_BUILD    := 2

# RIPEMD-160 batches run on the build with every path, so that SHA-256,
# Keccak and RIPEMD-160 batches meet in one instance. The RIPEMD-only build
# runs a short acceptance test, and the builds without the path must reject
# a RIPEMD-160 batch-start.
TOP_RMD_TESTS := rmd_accept rmd_accept_mont rmd_accept_koalabear rmd_accept_koalabear_mont rmd_accept_goldilocks \
                 rmd_accept_col rmd_accept_col_mont rmd_accept_col_koalabear rmd_accept_col_koalabear_mont \
                 rmd_accept_col_goldilocks rmd_lengths rmd_page_cross rmd_exact_fill rmd_exact_fill_col \
                 rmd_continuation rmd_known_answers rmd_switch rmd_read_error rmd_read_error_beats \
                 rmd_write_error rmd_errors_random rmd_errors_random_col rmd_errors_random_check rmd_malformed \
                 rmd_abort rmd_dr21_abort_wready rmd_dr21_abort_wready_col rmd_reset_mid rmd_two_hashes \
                 rmd_latency rmd_latency_mont rmd_latency_koalabear rmd_latency_goldilocks rmd_latency_col \
                 rmd_latency_col_mont rmd_latency_col_koalabear rmd_latency_col_goldilocks \
                 rmd_occupancy_row rmd_occupancy_col rmd_id rmd_only_accept rmd_only_id rmd_not_built \
                 rmd_not_built_keccak rmd_abort_rows rmd_chain rmd_rows_large rmd_constant \
                 rmd_constant_col_mont rmd_result_hold rmd_result_hold_goldilocks rmd_digest_wait \
                 rmd_hold_channels

top_rmd_accept_ARGS         := +test=accept +seed=401 +hash=ripemd +cont +batch=1:200:96 +batch=1:6:4096 \
                               +batch=1:3:1024 +tag=_rmd
top_rmd_accept_mont_ARGS    := +test=accept +seed=402 +hash=ripemd +cont +mont +batch=1:200:96 +batch=1:6:4096 \
                               +tag=_rmd_mont
top_rmd_accept_koalabear_ARGS := +test=accept +seed=403 +hash=ripemd +cont +field=koalabear +batch=1:40:128 \
                                 +batch=1:3:2048 +tag=_rmd_koalabear
top_rmd_accept_koalabear_mont_ARGS := +test=accept +seed=404 +hash=ripemd +cont +field=koalabear +mont \
                                      +batch=1:40:128 +batch=1:3:2048 +tag=_rmd_koalabear_mont
top_rmd_accept_goldilocks_ARGS := +test=accept +seed=405 +hash=ripemd +cont +field=goldilocks +batch=1:30:128 \
                                  +batch=1:2:1024 +tag=_rmd_goldilocks
top_rmd_accept_col_ARGS     := +test=accept +seed=406 +hash=ripemd +cont +layout=col +batch=1:40:128 \
                               +batch=1:3:2048 +tag=_rmd_col
top_rmd_accept_col_mont_ARGS := +test=accept +seed=407 +hash=ripemd +cont +layout=col +mont +batch=1:20:128 \
                                +batch=1:2:1024 +tag=_rmd_col_mont
top_rmd_accept_col_koalabear_ARGS := +test=accept +seed=408 +hash=ripemd +cont +layout=col +field=koalabear \
                                     +batch=1:20:128 +batch=1:2:1024 +tag=_rmd_col_koalabear
top_rmd_accept_col_koalabear_mont_ARGS := +test=accept +seed=409 +hash=ripemd +cont +layout=col +field=koalabear \
                                          +mont +batch=1:20:128 +batch=1:2:1024 +tag=_rmd_col_koalabear_mont
top_rmd_accept_col_goldilocks_ARGS := +test=accept +seed=410 +hash=ripemd +cont +layout=col +field=goldilocks \
                                      +batch=1:20:128 +batch=1:2:1024 +tag=_rmd_col_goldilocks
top_rmd_lengths_ARGS        := +test=lengths +seed=411 +hash=ripemd +tag=_rmd
top_rmd_page_cross_ARGS     := +test=page_cross +seed=412 +hash=ripemd +tag=_rmd
top_rmd_exact_fill_ARGS     := +test=rmd_exact_fill +seed=413
top_rmd_exact_fill_col_ARGS := +test=rmd_exact_fill +seed=414 +layout=col +tag=_col
top_rmd_continuation_ARGS   := +test=continuation +seed=415 +hash=ripemd +tag=_rmd
top_rmd_known_answers_ARGS  := +test=rmd_known_answers +seed=416
top_rmd_switch_ARGS         := +test=rmd_switch +seed=417
top_rmd_read_error_ARGS     := +test=read_error +seed=418 +hash=ripemd +tag=_rmd
top_rmd_read_error_beats_ARGS := +test=read_error_beats +seed=419 +hash=ripemd +r_delay=1:40 +tag=_rmd
top_rmd_write_error_ARGS    := +test=write_error +seed=420 +hash=ripemd +tag=_rmd
top_rmd_errors_random_ARGS  := +test=errors_random +seed=421 +hash=ripemd +rounds=12 +kinds=0,1,0,1,2,3,4,10 \
                               +tag=_rmd
top_rmd_errors_random_col_ARGS := +test=errors_random +seed=422 +hash=ripemd +layout=col +field=goldilocks \
                                  +rounds=8 +kinds=0,1,2,10 +tag=_rmd_col
top_rmd_errors_random_check_ARGS := +test=errors_random +seed=423 +hash=ripemd +rounds=12 +kinds=8,9,9 \
                                    +tag=_rmd_check
top_rmd_malformed_ARGS      := +test=rmd_malformed +seed=424
top_rmd_abort_ARGS          := +test=abort +seed=425 +hash=ripemd +tag=_rmd
top_rmd_dr21_abort_wready_ARGS := +test=dr21_abort_wready +seed=426 +hash=ripemd +after_beats=5000 +tag=_rmd
top_rmd_dr21_abort_wready_col_ARGS := +test=dr21_abort_wready +seed=427 +hash=ripemd +layout=col +wvalid \
                                      +after_beats=20000 +tag=_rmd_col
top_rmd_reset_mid_ARGS      := +test=reset_mid +seed=428 +hash=ripemd +first_access +tag=_rmd
top_rmd_two_hashes_ARGS     := +test=two_hashes +seed=429 +hash=ripemd +rounds=3 +tag=_rmd
top_rmd_latency_ARGS        := +test=latency +seed=430 +fixed +hash=ripemd +tag=_rmd
top_rmd_latency_mont_ARGS   := +test=latency +seed=431 +fixed +hash=ripemd +mont +tag=_rmd_mont
top_rmd_latency_koalabear_ARGS := +test=latency +seed=432 +fixed +hash=ripemd +field=koalabear +tag=_rmd_koalabear
top_rmd_latency_goldilocks_ARGS := +test=latency +seed=433 +fixed +hash=ripemd +field=goldilocks \
                                   +tag=_rmd_goldilocks
top_rmd_latency_col_ARGS    := +test=latency +seed=434 +fixed +hash=ripemd +layout=col +tag=_rmd_col
top_rmd_latency_col_mont_ARGS := +test=latency +seed=435 +fixed +hash=ripemd +layout=col +mont +tag=_rmd_col_mont
top_rmd_latency_col_koalabear_ARGS := +test=latency +seed=436 +fixed +hash=ripemd +layout=col +field=koalabear \
                                      +tag=_rmd_col_koalabear
top_rmd_latency_col_goldilocks_ARGS := +test=latency +seed=437 +fixed +hash=ripemd +layout=col +field=goldilocks \
                                       +tag=_rmd_col_goldilocks
top_rmd_occupancy_row_ARGS  := +test=occupancy +seed=438 +fixed +hash=ripemd +target=90 +tag=_rmd_row
top_rmd_occupancy_col_ARGS  := +test=occupancy +seed=439 +fixed +hash=ripemd +layout=col +target=80 +tag=_rmd_col
top_rmd_id_ARGS             := +test=id +seed=440 +instances=2 +tag=_rmd
top_rmd_only_accept_ARGS    := +test=accept +seed=441 +hash=ripemd +cont +batch=1:12:300 +batch=1:3:1500 \
                               +tag=_rmd_only
top_rmd_only_id_ARGS        := +test=id +seed=442 +instances=1 +tag=_rmd_only
top_rmd_not_built_ARGS      := +test=rmd_not_built +seed=443
top_rmd_not_built_keccak_ARGS := +test=rmd_not_built +seed=444 +tag=_keccak
top_rmd_abort_rows_ARGS     := +test=rmd_abort_rows +seed=445
top_rmd_chain_ARGS          := +test=rmd_chain +seed=446 +length=1000
top_rmd_rows_large_ARGS     := +test=rmd_rows_large +seed=447
top_rmd_constant_ARGS       := +test=rmd_constant +seed=448
top_rmd_constant_col_mont_ARGS := +test=rmd_constant +seed=449 +layout=col +field=koalabear +mont +tag=_col_mont
top_rmd_result_hold_ARGS    := +test=result_hold +seed=450 +hash=ripemd +hold=3000 +tag=_rmd
top_rmd_result_hold_goldilocks_ARGS := +test=result_hold +seed=451 +hash=ripemd +field=goldilocks +hold=6000 \
                                       +tag=_rmd_goldilocks
top_rmd_digest_wait_ARGS    := +test=dr16_digest_wait +seed=452 +hash=ripemd +b_delay=800:1000 +w_ready=1 \
                               +tag=_rmd
top_rmd_hold_channels_ARGS  := +test=hold_channels +seed=453 +hash=ripemd +rounds=4 +tag=_rmd

$(foreach t,$(TOP_RMD_TESTS),$(eval top_$t_BUILD := f1))
top_rmd_two_hashes_BUILD    := f2
top_rmd_id_BUILD            := f2
top_rmd_only_accept_BUILD   := r1
top_rmd_only_id_BUILD       := r1
top_rmd_not_built_BUILD     := 1
top_rmd_not_built_keccak_BUILD := k1

# logUp passes run on the full build with the path, so that trace and logUp
# batches of every hash meet in one instance. The targets of the SHA-256
# passes and a short acceptance test run on the build with the logUp path
# alone, and the builds without it must reject a logUp batch.
TOP_LOG_TESTS := log_accept log_accept_mont log_keccak log_rmd log_lengths log_page_cross log_continuation \
                 log_exact_fill log_empty log_keep log_change log_encoding log_abort_build log_abort_pass \
                 log_errors_build log_errors_pass log_reset_build log_reset_pass log_trace_between \
                 log_two_instances log_malformed log_only_accept log_latency log_latency_mont log_build \
                 log_rate log_rate_kec log_rate_rmd log_desc_err
TOP_LOG_DESC_TESTS := log_not_built log_not_built_full log_id log_only_id

top_log_accept_ARGS         := +test=log_accept +seed=501 +mixed +batch=1:200:96 +batch=1:4:4096
top_log_accept_mont_ARGS    := +test=log_accept +seed=502 +mont +mixed +batch=1:200:96 +batch=1:4:4096 +tag=_mont
top_log_keccak_ARGS         := +test=log_accept +seed=503 +hash=both +mixed +batch=1:30:400 +batch=1:3:1500 \
                               +batch=1:20:300 +tag=_keccak
top_log_rmd_ARGS            := +test=log_accept +seed=504 +hash=ripemd +cont +mixed +batch=1:100:96 \
                               +batch=1:4:2048 +batch=1:20:300 +mont +tag=_rmd
top_log_lengths_ARGS        := +test=log_lengths +seed=505
top_log_page_cross_ARGS     := +test=log_page_cross +seed=506
top_log_continuation_ARGS   := +test=log_continuation +seed=507 +mont
top_log_exact_fill_ARGS     := +test=log_exact_fill +seed=508
top_log_empty_ARGS          := +test=log_empty +seed=509
top_log_keep_ARGS           := +test=log_keep +seed=510 +fixed
top_log_change_ARGS         := +test=log_change +seed=511 +fixed
top_log_encoding_ARGS       := +test=log_encoding +seed=512 +fixed
top_log_abort_build_ARGS    := +test=log_abort_build +seed=513
top_log_abort_pass_ARGS     := +test=log_abort_pass +seed=514 +mont
top_log_errors_build_ARGS   := +test=log_errors_build +seed=515 +rounds=4
top_log_errors_pass_ARGS    := +test=log_errors_pass +seed=516 +rounds=6
top_log_reset_build_ARGS    := +test=log_reset +seed=517 +phase=build
top_log_reset_pass_ARGS     := +test=log_reset +seed=518 +phase=pass +mont
top_log_trace_between_ARGS  := +test=log_trace_between +seed=519
top_log_two_instances_ARGS  := +test=log_two_instances +seed=520 +rounds=3
top_log_malformed_ARGS      := +test=log_malformed +seed=521
top_log_id_ARGS             := +test=id +seed=522 +instances=2 +tag=_log
top_log_only_accept_ARGS    := +test=log_accept +seed=523 +batch=1:12:300 +batch=1:3:1500 +tag=_only
top_log_only_id_ARGS        := +test=id +seed=524 +instances=1 +tag=_log_only
top_log_latency_ARGS        := +test=log_latency +seed=525 +fixed
top_log_latency_mont_ARGS   := +test=log_latency +seed=526 +fixed +mont +tag=_mont
top_log_build_ARGS          := +test=log_build +seed=527 +fixed
# The rate tests run a 16 KiB message in CI, many rows past the pass's head,
# and the 64 KiB message of Performance in top_long
TOP_LOG_RATE_LENGTH ?= 16384
top_log_rate_ARGS           := +test=log_rate +seed=528 +fixed +target=90 +length=$(TOP_LOG_RATE_LENGTH)
top_log_rate_kec_ARGS       := +test=log_rate +seed=529 +fixed +hash=keccak +target=90 +length=$(TOP_LOG_RATE_LENGTH) \
                               +tag=_kec
top_log_rate_rmd_ARGS       := +test=log_rate +seed=530 +fixed +hash=ripemd +row_cycles=49 \
                               +length=$(TOP_LOG_RATE_LENGTH) +tag=_rmd
top_log_not_built_ARGS      := +test=log_not_built +seed=531
top_log_not_built_full_ARGS := +test=log_not_built +seed=532 +tag=_full
top_log_desc_err_ARGS       := +test=log_desc_err +seed=533 +abort_after=3000

$(foreach t,$(TOP_LOG_TESTS),$(eval top_$t_BUILD := fl1))
top_log_two_instances_BUILD := fl2
top_log_id_BUILD            := fl2
$(foreach t,log_only_accept log_only_id log_latency log_latency_mont log_build log_rate,\
  $(eval top_$t_BUILD := l1))
top_log_not_built_BUILD     := 1
top_log_not_built_full_BUILD := f1

TESTS += $(addprefix top_,$(TOP_TESTS) $(TOP_KEC_TESTS) $(TOP_RMD_TESTS) $(TOP_LOG_DESC_TESTS) $(TOP_LOG_TESTS))

# Parallel tests share one build, so the build goes through one lock
$(addprefix test-top_,$(TOP_TESTS) $(TOP_KEC_TESTS) $(TOP_RMD_TESTS) $(TOP_LOG_TESTS) $(TOP_LOG_DESC_TESTS)): test-top_%:
	@mkdir -p $(VERIF_BUILD)
	flock $(VERIF_LOCK) $(VERIF_MAKE) $(VERIF_BUILD)/top$(or $(top_$*_BUILD),1)/Vgw_harness
	$(VERIF_BUILD)/top$(or $(top_$*_BUILD),1)/Vgw_harness $(top_$*_ARGS)

# Long acceptance run, outside make test: the full 1 to 200 messages of 0 to
# 4 KiB on several seeds, canonical and Montgomery, then one seed in
# column-major BabyBear and one in Goldilocks, on the Keccak build one seed
# of each Keccak hash, and on the build with every path two RIPEMD-160
# seeds, far past the CI budget. Where gw_top has the logUp path, two seeds
# run every batch as a trace pass and a logUp pass, canonical and Montgomery,
# and the logUp rate tests run the 64 KiB message.
TOP_LONG_SEEDS ?= 1 2 3 4
TOP_LONG_COL_SEED ?= 5
TOP_LONG_GOLDILOCKS_SEED ?= 6
TOP_LONG_KECCAK_SEED ?= 7
TOP_LONG_SHA3_SEED ?= 8
TOP_LONG_RIPEMD_SEED ?= 9
TOP_LONG_RIPEMD_COL_SEED ?= 10
TOP_LONG_LOGUP_SEEDS ?= 11 12
.PHONY: test-top_long
test-top_long:
	@mkdir -p $(VERIF_BUILD)
	flock $(VERIF_LOCK) $(VERIF_MAKE) $(VERIF_BUILD)/top1/Vgw_harness
	set -e; for seed in $(TOP_LONG_SEEDS); do \
	  $(VERIF_BUILD)/top1/Vgw_harness +test=accept +seed=$$seed +batches=3 +cont +tag=_long; \
	  $(VERIF_BUILD)/top1/Vgw_harness +test=accept +seed=$$seed +batches=3 +mont +tag=_long_mont; \
	done
	$(VERIF_BUILD)/top1/Vgw_harness +test=accept +seed=$(TOP_LONG_COL_SEED) +batches=3 +cont +layout=col \
	  +tag=_long_col
	$(VERIF_BUILD)/top1/Vgw_harness +test=accept +seed=$(TOP_LONG_GOLDILOCKS_SEED) +batches=3 +cont \
	  +field=goldilocks +tag=_long_goldilocks
	flock $(VERIF_LOCK) $(VERIF_MAKE) $(VERIF_BUILD)/topk1/Vgw_harness
	$(VERIF_BUILD)/topk1/Vgw_harness +test=accept +seed=$(TOP_LONG_KECCAK_SEED) +batches=3 +hash=keccak \
	  +tag=_long_keccak
	$(VERIF_BUILD)/topk1/Vgw_harness +test=accept +seed=$(TOP_LONG_SHA3_SEED) +batches=3 +hash=sha3 +mont \
	  +layout=col +tag=_long_sha3
	flock $(VERIF_LOCK) $(VERIF_MAKE) $(VERIF_BUILD)/topf1/Vgw_harness
	$(VERIF_BUILD)/topf1/Vgw_harness +test=accept +seed=$(TOP_LONG_RIPEMD_SEED) +batches=3 +cont +hash=ripemd \
	  +tag=_long_ripemd
	$(VERIF_BUILD)/topf1/Vgw_harness +test=accept +seed=$(TOP_LONG_RIPEMD_COL_SEED) +batches=3 +hash=ripemd \
	  +layout=col +field=koalabear +mont +tag=_long_ripemd_col
	flock $(VERIF_LOCK) $(VERIF_MAKE) $(VERIF_BUILD)/topfl1/Vgw_harness
	set -e; for seed in $(TOP_LONG_LOGUP_SEEDS); do \
	  $(VERIF_BUILD)/topfl1/Vgw_harness +test=log_accept +seed=$$seed +batches=3 +cont +mixed +tag=_long; \
	  $(VERIF_BUILD)/topfl1/Vgw_harness +test=log_accept +seed=$$seed +batches=3 +mont +mixed +tag=_long_mont; \
	done
	$(VERIF_BUILD)/topfl1/Vgw_harness +test=log_rate +seed=529 +fixed +hash=keccak +target=90 \
	  +tag=_kec_long
	flock $(VERIF_LOCK) $(VERIF_MAKE) $(VERIF_BUILD)/topl1/Vgw_harness
	$(VERIF_BUILD)/topl1/Vgw_harness +test=log_rate +seed=528 +fixed +target=90 +tag=_long
	$(VERIF_BUILD)/topfl1/Vgw_harness +test=log_rate +seed=530 +fixed +hash=ripemd +row_cycles=49 \
	  +tag=_rmd_long

# Random sweep of the Keccak build, outside make test. Every seed draws its
# own layout, field, encoding and memory timing (dv/scripts/kec_sweep.sh).
KEC_SWEEP_SEEDS ?= $(shell seq 5001 5044)
KEC_SWEEP_SHA_SEEDS ?= $(shell seq 6001 6006)
KEC_SWEEP_ERROR_SEEDS ?= $(shell seq 7001 7012)
.PHONY: test-top_kec_sweep
test-top_kec_sweep:
	@mkdir -p $(VERIF_BUILD)
	flock $(VERIF_LOCK) $(VERIF_MAKE) $(VERIF_BUILD)/topk1/Vgw_harness
	KEC_SEEDS="$(KEC_SWEEP_SEEDS)" SHA_SEEDS="$(KEC_SWEEP_SHA_SEEDS)" ERR_SEEDS="$(KEC_SWEEP_ERROR_SEEDS)" \
	  SWEEP_DIR=$(BUILD)/kec_sweep JOBS=$(JOBS) bash dv/scripts/kec_sweep.sh $(VERIF_BUILD)/topk1/Vgw_harness

endif
