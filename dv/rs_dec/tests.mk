# RS decoder testbench
RS_DEC_BUILD := $(BUILD)/rs_dec
RS_DEC_BIN := $(RS_DEC_BUILD)/Vtb_rs_dec
RS_DEC_RTL := $(shell sed -n 's/^\(rtl\/.*\.v\)$$/\1/p' rtl/gfl_rs_dec.f)
RS_DEC_SRCS := $(RS_DEC_RTL) dv/checkers/gfl_rs_dec_checker.sv dv/rs_dec/tb_rs_dec.sv
RS_DEC_CASES := $(wildcard dv/tests/cases/rs_dec/*.txt)

RS_DEC_TESTS := rs_dec_random rs_dec_gaps rs_dec_burst_uncorr rs_dec_order rs_dec_lane_reset
TESTS += $(RS_DEC_TESTS)

$(RS_DEC_BIN): $(RS_DEC_SRCS) rtl/include/gfl_defs.vh rtl/include/gfl_gf_tables.vh
	@mkdir -p $(RS_DEC_BUILD)
	$(VERILATOR) $(VFLAGS) -Mdir $(RS_DEC_BUILD) --top-module tb_rs_dec -o Vtb_rs_dec \
	  $(RS_DEC_SRCS) >$(RS_DEC_BUILD)/build.log 2>&1 || (tail -n 40 $(RS_DEC_BUILD)/build.log; exit 1)

rs_dec_seed_random := 1
rs_dec_seed_gaps := 2
rs_dec_seed_burst_uncorr := 3
rs_dec_seed_order := 4
rs_dec_seed_lane_reset := 5

$(RS_DEC_TESTS): rs_dec_%: $(RS_DEC_BIN) $(RS_DEC_CASES)
	@scripts/run_one.sh $@ $(RS_DEC_BIN) +test=$* +seed=$(rs_dec_seed_$*) $(VRUN)
