ALIGN_BUILD := $(BUILD)/align
ALIGN_BIN := $(ALIGN_BUILD)/Vtb_align
ALIGN_SRCS := rtl/gfl_align.v rtl/gfl_rx_health.v dv/checkers/gfl_align_checker.sv \
	dv/checkers/gfl_rx_health_checker.sv dv/align/tb_align.sv

ALIGN_TESTS := align_offsets_low align_offsets_high align_gap_marker align_hysteresis \
	align_dec_feedback align_timeout align_lane_reset align_ivl1024 align_stale_verdicts
TESTS += $(ALIGN_TESTS) align_enc_loop

# Framer output through a lane model into the aligner
LOOP_BIN := $(ALIGN_BUILD)/loop/Vtb_enc_align
LOOP_SRCS := rtl/gfl_fec_enc.v rtl/gfl_align.v dv/checkers/gfl_fec_enc_checker.sv \
	dv/checkers/gfl_align_checker.sv dv/align/tb_enc_align.sv

align_seed_offsets_low := 11
align_seed_offsets_high := 12
align_seed_gap_marker := 13
align_seed_hysteresis := 14
align_seed_dec_feedback := 15
align_seed_timeout := 16
align_seed_lane_reset := 17
align_seed_ivl1024 := 18
align_seed_stale_verdicts := 20

$(ALIGN_BIN): $(ALIGN_SRCS) rtl/include/gfl_defs.vh
	@mkdir -p $(ALIGN_BUILD)
	$(VERILATOR) $(VFLAGS) -Mdir $(ALIGN_BUILD) --top-module tb_align -o Vtb_align \
	  $(ALIGN_SRCS) >$(ALIGN_BUILD)/build.log 2>&1 || (tail -n 40 $(ALIGN_BUILD)/build.log; exit 1)

$(ALIGN_TESTS): align_%: $(ALIGN_BIN)
	@scripts/run_one.sh $@ $(ALIGN_BIN) +test=$* +seed=$(align_seed_$*) $(VRUN)

$(LOOP_BIN): $(LOOP_SRCS) rtl/include/gfl_defs.vh rtl/include/gfl_rs_enc_tables.vh
	@mkdir -p $(ALIGN_BUILD)/loop
	$(VERILATOR) $(VFLAGS) -Mdir $(ALIGN_BUILD)/loop --top-module tb_enc_align -o Vtb_enc_align \
	  $(LOOP_SRCS) >$(ALIGN_BUILD)/loop/build.log 2>&1 || (tail -n 40 $(ALIGN_BUILD)/loop/build.log; exit 1)

align_enc_loop: $(LOOP_BIN)
	@scripts/run_one.sh $@ $(LOOP_BIN) +seed=19 $(VRUN)
