# FORMAL PROOFS
# SymbiYosys proofs on small harnesses, one .sby per proof. A proof that
# fails, times out or ends undecided fails the target.
FORMAL_BUILD ?= $(BUILD)/formal
FORMAL_PROOFS := \
	reseq_window \
	reseq_data \
	link_ctrl \
	spray_lane \
	spray_ingress \
	rs_dec \
	replay \
	replay_nak

.PHONY: formal

formal:
	@mkdir -p $(FORMAL_BUILD)
	@formal/run_formal.sh $(FORMAL_BUILD) $(FORMAL_PROOFS)
