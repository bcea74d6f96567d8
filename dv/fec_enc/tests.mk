FEC_ENC_BUILD := $(BUILD)/fec_enc
FEC_ENC_BIN := $(FEC_ENC_BUILD)/Vtb_fec_enc
FEC_ENC_SRCS := rtl/gfl_fec_enc.v dv/checkers/gfl_fec_enc_checker.sv dv/fec_enc/tb_fec_enc.sv
FEC_ENC_CASES := $(wildcard dv/tests/cases/fec_enc/*.hex)

FEC_ENC_TESTS := fec_enc_strobe_full fec_enc_strobe_pam4 fec_enc_strobe_nrz \
	fec_enc_strobe_random fec_enc_lane_control fec_enc_count_wrap
TESTS += $(FEC_ENC_TESTS)

$(FEC_ENC_BIN): $(FEC_ENC_SRCS) rtl/include/gfl_defs.vh rtl/include/gfl_rs_enc_tables.vh
	@mkdir -p $(FEC_ENC_BUILD)
	$(VERILATOR) $(VFLAGS) -Mdir $(FEC_ENC_BUILD) --top-module tb_fec_enc -o Vtb_fec_enc \
	  $(FEC_ENC_SRCS) >$(FEC_ENC_BUILD)/build.log 2>&1 || (tail -n 40 $(FEC_ENC_BUILD)/build.log; exit 1)

fec_enc_seed_strobe_full := 1
fec_enc_seed_strobe_pam4 := 2
fec_enc_seed_strobe_nrz := 3
fec_enc_seed_strobe_random := 4
fec_enc_seed_lane_control := 5
fec_enc_seed_count_wrap := 6

$(FEC_ENC_TESTS): fec_enc_%: $(FEC_ENC_BIN) $(FEC_ENC_CASES)
	@scripts/run_one.sh $@ $(FEC_ENC_BIN) +test=$* +seed=$(fec_enc_seed_$*) $(VRUN)
