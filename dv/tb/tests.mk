# TOP-LEVEL TESTBENCH
# One Verilator build of two gfl_top instances back to back; the test is
# chosen at run time with +test.
TOP_BUILD := $(BUILD)/tb
TOP_TB := $(TOP_BUILD)/Vtb_top
TOP_REF_SOURCES := dv/tb/ref/gfl_ref_pkg.sv dv/tb/ref/gfl_ref_dpi.c
TOP_CHECKERS := $(sort $(wildcard dv/checkers/*.sv))
TOP_TB_SOURCES := dv/tb/gfl_tb_if.sv dv/tb/gfl_tb_pkg.sv dv/tb/gfl_tb_cover_probe.sv dv/tb/tb_top.sv
TOP_RTL := $(filter-out +%,$(shell cat rtl/gfl_top.f))

TOP_TESTS := \
	top_traffic_pam4x8 \
	top_slot_positions \
	top_no_nak_under_load \
	top_ctrl_ahead_of_data \
	top_random_errors \
	top_seq_wrap_replay \
	top_uncorr_oldest \
	top_nak_lost \
	top_marker_boundary \
	top_rst_n_traffic \
	top_link_soft_reset \
	top_lane_soft_reset \
	top_rst_equal_epoch \
	top_init_lost \
	top_soft_reset_wrap \
	top_rx_hold_reinit \
	top_holdoff_alias \
	top_lane_removal \
	top_one_lane_relock \
	top_backpressure_long \
	top_latency \
	top_goodput \
	top_goodput_rt1 \
	top_goodput_rt2 \
	top_goodput_mix \
	top_apb_regs \
	top_rst_n_during_init \
	top_init_guard_round_trip \
	top_reinit_during_init \
	top_dup_small_window \
	top_mark_wrap_idle_lane \
	top_cover_config_min \
	top_cover_w1c \
	top_cover_bad_markers \
	top_cover_linkdown \
	top_cover_init_reorder \
	top_cover_init_skew \
	top_cover_holdoff_skip \
	top_sel_one_codeword \
	top_sel_multi_loss \
	top_sel_nak_lost \
	top_sel_seq_wrap \
	top_sel_oldest_other_lane \
	top_lane_remove_inflight \
	top_lane_add \
	top_lane_remove_sequence \
	top_replay_unhealthy_lane \
	top_nak_queue_full \
	top_every_nak_lost \
	top_ack_err_bringup \
	top_lane_cut_crc \
	top_apb_during_reset \
	top_replay_lost_holdoff \
	top_lane_remove_nak \
	top_lane_readd_fast \
	top_rst_n_no_false_loss \
	top_crc_error_replay \
	top_meet_ack_nak \
	top_timeout_meets_nak \
	top_timeout_first_flit \
	top_recheck_waiting \
	top_ready_sees_beat \
	top_clear_delayed \
	top_rx_queue_stress \
	top_irq_after_reset \
	top_reinit_errors \
	top_lane_shares_mix \
	top_reinit_traffic \
	top_nak_queue_reinit \
	top_rogue_window_error \
	top_rogue_ack_error \
	top_rogue_stale \
	top_status_order \
	top_quick_link_resets \
	top_status_forget \
	top_status_forget_in_init \
	top_link_down_timeout \
	top_health_corrected \
	top_health_remove_on_irq \
	top_irq_link_lane \
	top_irq_errors \
	top_irq_w1c_meet

TOP_TESTS += top_nak_period_start
TOP_TESTS += top_rogue_far_data
TOP_TESTS += top_lock_loss_bad top_lock_loss_uncorr top_irq_w1c_last_bit
TOP_TESTS += top_status_epoch_edge top_status_upper_half
TOP_TESTS += top_lock_loss_once_uncorr
TOP_TESTS += top_lock_loss_once_count
TOP_TESTS += top_down_init_ack
TOP_TESTS += top_lane_rst_pulse
TOP_TESTS += top_restart_rst_one_lane top_restart_rst_all_lanes top_restart_unlock_lost top_restart_tx_en_one_lane \
	top_restart_tx_en_all_lanes
TOP_TESTS += top_restart_kept_tx_en_one_lane top_restart_kept_rst_one_lane top_restart_kept_tx_en_all_lanes \
	top_restart_kept_rst_all_lanes top_restart_kept_late_cut
TOP_TESTS += top_restart_many_tx_en_one_lane top_restart_many_rst_one_lane top_restart_many_tx_en_all_lanes \
	top_restart_many_rst_all_lanes
TOP_TESTS += top_restart_stale_status top_restart_long_wait
TOP_TESTS += top_restart_kept_lock top_restart_kept_lock_all_lanes

TESTS += $(TOP_TESTS)
LONG_TESTS += top_goodput top_goodput_rt1 top_goodput_rt2 top_goodput_mix top_latency top_cover_w1c \
	top_status_order top_reinit_errors top_reinit_traffic

# Each compiler job of this build takes about 2.5 GB, so at most four run at once
TOP_BUILD_JOBS ?= $(shell n=$(JOBS); [ $$n -gt 4 ] && n=4; echo $$n)

# The C++ is concatenated into TOP_BUILD_GROUPS files per kind, whatever the
# job count, so one job never compiles more than a quarter of the model.
# Verilator is run first and the C++ compiled after it exits, because
# verilator_bin holds about 1.7 GB for as long as it waits on its own build.
TOP_BUILD_GROUPS ?= 4

# Every test runs on seed 1 unless TOP_SEED is given
TOP_SEED ?= 1
TOP_VFLAGS ?=

$(TOP_TB): $(TOP_REF_SOURCES) $(TOP_TB_SOURCES) $(wildcard dv/tb/*.svh) $(TOP_CHECKERS) $(TOP_RTL) \
	  $(wildcard rtl/include/*.vh) rtl/gfl_top.f
	@mkdir -p $(TOP_BUILD)
	$(VERILATOR) $(filter-out --binary,$(VFLAGS)) --main --exe --output-groups $(TOP_BUILD_GROUPS) -Mdir $(TOP_BUILD) --top-module tb_top +incdir+dv/tb $(TOP_VFLAGS) \
	  -f rtl/gfl_top.f $(TOP_REF_SOURCES) $(TOP_CHECKERS) $(TOP_TB_SOURCES) -LDFLAGS -lz
	$(MAKE) --no-print-directory -C $(TOP_BUILD) -f Vtb_top.mk -j$(TOP_BUILD_JOBS) $(VMAKEFLAGS) Vtb_top

$(TOP_TESTS): $(TOP_TB)
	@scripts/run_one.sh $@ $(TOP_TB) $(VRUN) +test=$@ +seed=$(TOP_SEED)

.PHONY: test-top
test-top:
	@$(MAKE) --no-print-directory test TESTS="$(TOP_TESTS)"

# RANGE
# make range runs every row of the range table on the one top-level build,
# outside CI. The named points below are its worst rows, with a shorter
# window, and run in the suite.
RANGE_POINTS := dv/tb/range_points.txt

.PHONY: range
range: $(TOP_TB)
	@JOBS=$(JOBS) RANGE_SELECT='$(RANGE_SELECT)' scripts/run_range.sh $(RANGE_POINTS) $(TOP_TB) $(VRUN) +seed=$(TOP_SEED)

RANGE_TESTS := \
	top_range_worst_nrz1 \
	top_range_worst_nrz257 \
	top_range_worst_nrz5 \
	top_range_worst_nrz6 \
	top_range_worst_nrz6_2us \
	top_range_worst_nrz8 \
	top_range_worst_pam4x8 \
	top_one_bank_7lanes \
	top_one_bank_8lanes

RANGE_ARGS_top_range_worst_nrz1 := +lanes=20 +nrz=20 +skew=0,0,0,0,0,0,0,0 +loops=min
RANGE_ARGS_top_range_worst_nrz257 := +lanes=a4 +nrz=a4 +skew=0,0,44,0,0,0,0,48 +loops=1us
RANGE_ARGS_top_range_worst_nrz5 := +lanes=4f +nrz=4f +skew=29,48,45,14,0,0,0,0 +loops=min
RANGE_ARGS_top_range_worst_nrz6 := +lanes=ed +nrz=ed +skew=0,0,32,28,0,48,28,37 +loops=min
RANGE_ARGS_top_range_worst_nrz6_2us := +lanes=ed +nrz=ed +skew=0,0,32,28,0,48,28,37 +loops=2us
RANGE_ARGS_top_range_worst_nrz8 := +lanes=ff +nrz=ff +skew=43,48,29,0,42,19,18,30 +loops=min
RANGE_ARGS_top_range_worst_pam4x8 := +lanes=ff +nrz=00 +skew=39,9,7,8,48,6,48,0 +loops=2us

TESTS += $(RANGE_TESTS)

$(RANGE_TESTS): $(TOP_TB)
	@scripts/run_one.sh $@ $(TOP_TB) $(VRUN) +test=$@ +seed=$(TOP_SEED) $(RANGE_ARGS_$@)
