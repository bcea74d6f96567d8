# REFERENCE CODEC AND LANE DECODER
# Other testbenches compile REF_SOURCES and link with REF_LDFLAGS to use gfl_ref_pkg.
REF_SOURCES := dv/tb/ref/gfl_ref_pkg.sv dv/tb/ref/gfl_ref_dpi.c
REF_LDFLAGS := -LDFLAGS -lz
REF_BUILD := $(BUILD)/ref
REF_TB := $(REF_BUILD)/Vtb_ref_selftest
REF_VECTORS := dv/tests/cases/ref/gfl_ref_vectors.txt

TESTS += ref_codec_selftest ref_lane_decoder_selftest

$(REF_TB): $(REF_SOURCES) dv/ref/tb_ref_selftest.sv rtl/include/gfl_defs.vh
	$(VERILATOR) $(VFLAGS) -Mdir $(REF_BUILD) --top-module tb_ref_selftest \
	  $(REF_SOURCES) dv/ref/tb_ref_selftest.sv $(REF_LDFLAGS)

ref_codec_selftest: $(REF_TB)
	@scripts/run_one.sh $@ $(REF_TB) $(VRUN) +test=$@ +seed=1 +vectors=$(REF_VECTORS)

ref_lane_decoder_selftest: $(REF_TB)
	@scripts/run_one.sh $@ $(REF_TB) $(VRUN) +test=$@ +seed=2

# Regenerates the galois and zlib vectors (takes about a minute)
.PHONY: ref_vectors
ref_vectors:
	$(PYTHON) scripts/gen_ref_vectors.py --out $(REF_VECTORS)
